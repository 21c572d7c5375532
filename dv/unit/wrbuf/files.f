+incdir+rtl
rtl/dvr_wrbuf.v
dv/checkers/dvr_wrbuf_chk.sv
dv/unit/wrbuf/tb_wrbuf.sv
