+incdir+rtl
rtl/dvr_rdarb.v
dv/checkers/dvr_rdarb_chk.sv
dv/unit/rdarb/tb_rdarb.sv
