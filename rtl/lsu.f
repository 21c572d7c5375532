+incdir+rtl
rtl/dvr_lsu_decode.v
