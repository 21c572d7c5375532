+incdir+rtl
+incdir+dv/unit/lsu_decode
rtl/dvr_lsu_decode.v
dv/unit/lsu_decode/tb_lsu_decode.sv
