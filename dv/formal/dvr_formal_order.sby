# Ordering on the scoreboard, with loads and cross-lane operands in use. PDR
# did not close either proof within 25 minutes, so these run outside CI, and
# order_bmc is a bounded check from reset.

[tasks]
order_raw prove
order_war prove
order_bmc

[options]
prove: mode prove
order_bmc: mode bmc
order_bmc: depth 7
timeout 1500

[engines]
prove: abc pdr
order_bmc: abc bmc3

[script]
read_slang -DFORMAL -DDVR_HARNESS=dvr_formal_chain -f rtl/dvr.f --top dvr_formal_chain -G LOADS=1 -G XLANE=1 dvr_formal_props.sv dvr_formal_chain.sv
prep -top dvr_formal_chain
flatten
order_raw: select -set keep c:*a_read_raw c:*a_aux_* %u
order_war: select -set keep c:*a_read_war c:*a_aux_* %u
order_bmc: select -set keep c:*a_read_raw c:*a_read_war %u c:*a_aux_* %u
chformal -assert -remove t:$check @keep %d
opt_clean
techmap
opt -fast
opt_clean
setundef -anyseq

[files]
rtl
dv/checkers/dvr_formal_props.sv
dv/formal/dvr_formal_chain.sv
