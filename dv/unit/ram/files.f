+incdir+rtl
rtl/dvr_ram.v
dv/macros/fakeregfile_32x46.v
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
dv/checkers/dvr_ram_chk.sv
dv/unit/ram/tb_ram.sv
