-f rtl/dvr.f
-GVLEN=128
-GLANES=1
-GBANKS=2
-GELEN=64
-GNR=4
-GNW=2
-GUNDO_DEPTH=16
dv/macros/fakeregfile_32x46.v
