+incdir+rtl
+incdir+dv/unit/lsu_decode
rtl/dvr_lsu_decode.v
rtl/dvr_lsu_iq.v
dv/checkers/dvr_lsu_iq_chk.sv
dv/unit/lsu_iq/tb_lsu_iq.sv
