+incdir+rtl
rtl/dvr_body.v
dv/unit/body/tb_body.sv
