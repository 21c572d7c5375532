-f rtl/dvr.f
-GVLEN=8192
-GLANES=16
-GBANKS=4
-GELEN=64
-GNR=8
-GNW=4
-GUNDO_DEPTH=64
dv/macros/fakeregfile_64x64.v
dv/macros/fakeregfile_128x64.v
