+incdir+rtl
rtl/dvr_map.v
dv/unit/map/tb_map.sv
