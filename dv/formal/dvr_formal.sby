[tasks]
save
save_cover

[options]
save: mode prove
save: depth 5
save_cover: mode cover
save_cover: depth 12
timeout 1500

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DDVR_HARNESS=dvr_formal_undo -f rtl/dvr.f --top dvr_formal_undo dvr_formal_props.sv dvr_formal_undo.sv
prep -top dvr_formal_undo
flatten
select -set keep c:*a_save_* c:*a_aux_* %u
chformal -assert -remove t:$check @keep %d
opt_clean
techmap
opt -fast
opt_clean
setundef -anyseq

[files]
rtl
dv/checkers/dvr_formal_props.sv
dv/formal/dvr_formal_undo.sv
