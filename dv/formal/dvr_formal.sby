[tasks]
save
save_cover save
order_raw order prove
order_war order prove
order_bmc order bmc

[options]
mode prove
save: depth 5
save: timeout 900
save_cover: mode cover
save_cover: depth 12
prove: timeout 1500
bmc: mode bmc
bmc: depth 20
bmc: timeout 1500

[engines]
save: smtbmc yices
prove: abc pdr
bmc: abc bmc3

[script]
order: read_slang -DFORMAL -DDVR_HARNESS=dvr_formal_chain -f rtl/dvr.f --top dvr_formal_chain -G LOADS=1 -G XLANE=1 dvr_formal_props.sv dvr_formal_chain.sv
save: read_slang -DFORMAL -DDVR_HARNESS=dvr_formal_undo -f rtl/dvr.f --top dvr_formal_undo dvr_formal_props.sv dvr_formal_undo.sv
order: prep -top dvr_formal_chain
save: prep -top dvr_formal_undo
flatten
order_raw: select -set keep c:*a_read_raw c:*a_aux_* %u
order_war: select -set keep c:*a_read_war c:*a_aux_* %u
order_bmc: select -set keep c:*a_read_raw c:*a_read_war %u c:*a_aux_* %u
save: select -set keep c:*a_save_* c:*a_aux_* %u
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
dv/formal/dvr_formal_undo.sv
