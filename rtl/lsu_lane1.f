-f rtl/lsu.f
-GVLEN=128
-GLANES=1
-GELEN=64
-GNRD=8
-GSQ_DEPTH=8
-GWCB_DEPTH=2
-GNWR=4
-GNPROBE=2
-GPAGE_BYTES=4096
