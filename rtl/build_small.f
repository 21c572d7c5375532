-f rtl/dvr.f
-GVLEN=256
-GLANES=2
-GBANKS=4
-GELEN=64
-GNR=5
-GNW=2
-GUNDO_DEPTH=32
