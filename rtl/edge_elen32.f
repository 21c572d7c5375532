-f rtl/dvr.f
-GVLEN=512
-GLANES=4
-GBANKS=4
-GELEN=32
-GNR=3
-GNW=1
-GUNDO_DEPTH=16
