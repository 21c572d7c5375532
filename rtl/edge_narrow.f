-f rtl/dvr.f
-GVLEN=1024
-GLANES=1
-GBANKS=16
-GELEN=64
-GNR=3
-GNW=1
-GUNDO_DEPTH=8
dv/macros/fakeregfile_32x46.v
