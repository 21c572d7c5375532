+incdir+rtl
rtl/dvr_map.v
rtl/dvr_body.v
rtl/dvr_byteen.v
rtl/dvr_hazard.v
rtl/dvr_ready.v
rtl/dvr_tbflag.v
rtl/dvr_spec.v
rtl/dvr_slots.v
rtl/dvr_chain.v
rtl/dvr_ram.v
rtl/dvr_bank.v
rtl/dvr_rdarb.v
rtl/dvr_wrbuf.v
rtl/dvr_undo.v
rtl/dvr_lane.v
rtl/dvr_xlane.v
rtl/dvr_top.v
