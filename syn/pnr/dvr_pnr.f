-f rtl/dvr.f
-GVLEN=128
-GLANES=1
-GBANKS=2
-GELEN=64
-GNR=3
-GNW=1
-GUNDO_DEPTH=8
