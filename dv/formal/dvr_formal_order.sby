# Ordering on the scoreboard, with loads and cross-lane operands in use, by
# k-induction over the auxiliary invariants of dvr_order_props and of the
# write port stages. order_bmc checks the two ordering properties alone
# from reset.

[tasks]
order
order_bmc

[options]
order: mode prove
order: depth 1
order_bmc: mode bmc
order_bmc: depth 10
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DDVR_HARNESS=dvr_formal_chain -f rtl/dvr.f --top dvr_formal_chain -G LOADS=1 -G XLANE=1 dvr_formal_props.sv dvr_formal_chain.sv
prep -top dvr_formal_chain
flatten
order: select -set keep c:*a_read_raw c:*a_read_war %u c:*a_aux_* %u
order_bmc: select -set keep c:*a_read_raw c:*a_read_war %u
chformal -assert -remove t:$check @keep %d
opt_clean
opt -fast
opt_clean
setundef -anyseq

[files]
rtl
dv/checkers/dvr_formal_props.sv
dv/formal/dvr_formal_chain.sv
