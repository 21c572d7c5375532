+incdir+rtl
rtl/dvr_lsu_decode.v
rtl/dvr_lsu_iq.v
