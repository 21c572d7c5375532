-f rtl/dvr.f
-GVLEN=4096
-GLANES=8
-GBANKS=8
-GELEN=64
-GNR=8
-GNW=4
-GUNDO_DEPTH=128
dv/macros/fakeregfile_32x46.v
