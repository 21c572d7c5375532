+incdir+rtl
rtl/dvr_map.v
rtl/dvr_xlane.v
dv/checkers/dvr_xlane_chk.sv
dv/unit/xlane/tb_xlane.sv
