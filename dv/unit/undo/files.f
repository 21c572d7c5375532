+incdir+rtl
rtl/dvr_ram.v
rtl/dvr_undo.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
dv/checkers/dvr_undo_chk.sv
dv/unit/undo/tb_undo.sv
