+incdir+rtl
rtl/dvr_ready.v
dv/unit/ready/tb_ready.sv
