+incdir+rtl
rtl/dvr_map.v
rtl/dvr_body.v
rtl/dvr_byteen.v
rtl/dvr_hazard.v
rtl/dvr_ready.v
rtl/dvr_tbflag.v
rtl/dvr_spec.v
rtl/dvr_slots.v
rtl/dvr_wrport.v
rtl/dvr_chain.v
rtl/dvr_ram.v
rtl/dvr_bank.v
rtl/dvr_rdarb.v
rtl/dvr_wrbuf.v
rtl/dvr_undo.v
rtl/dvr_lane.v
rtl/dvr_xlane.v
rtl/dvr_top.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
dv/checkers/dvr_top_chk.sv
dv/checkers/dvr_lane_chk.sv
dv/checkers/dvr_chain_chk.sv
dv/checkers/dvr_ram_chk.sv
dv/checkers/dvr_rdarb_chk.sv
dv/checkers/dvr_wrbuf_chk.sv
dv/checkers/dvr_chaining_chk.sv
dv/unit/top/tb_top_smoke.sv
