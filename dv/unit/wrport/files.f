+incdir+rtl
rtl/dvr_map.v
rtl/dvr_byteen.v
rtl/dvr_hazard.v
rtl/dvr_wrport.v
dv/checkers/dvr_wrport_chk.sv
dv/unit/wrport/tb_wrport.sv
