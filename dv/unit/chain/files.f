+incdir+rtl
rtl/dvr_map.v
rtl/dvr_body.v
rtl/dvr_hazard.v
rtl/dvr_byteen.v
rtl/dvr_ready.v
rtl/dvr_tbflag.v
rtl/dvr_spec.v
rtl/dvr_slots.v
rtl/dvr_chain.v
dv/checkers/dvr_chain_chk.sv
dv/unit/chain/tb_chain.sv
