+incdir+dv/model
+incdir+dv/tb
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
dv/checkers/dvr_top_chk.sv
dv/checkers/dvr_lane_chk.sv
dv/checkers/dvr_chain_chk.sv
dv/checkers/dvr_ram_chk.sv
dv/checkers/dvr_rdarb_chk.sv
dv/checkers/dvr_xlane_chk.sv
dv/checkers/dvr_wrbuf_chk.sv
dv/checkers/dvr_undo_chk.sv
dv/checkers/dvr_chaining_chk.sv
dv/checkers/dvr_wrport_chk.sv
dv/checkers/dvr_formal_props.sv
dv/tb/dvr_cov.sv
dv/tb/dvr_tb_pkg.sv
dv/tb/tb.sv
dv/model/dvr_model.c
dv/model/dvr_model_dpi.c
