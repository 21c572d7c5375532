-f rtl/lsu.f
-GVLEN=256
-GLANES=2
-GELEN=64
-GNRD=16
-GSQ_DEPTH=16
-GWCB_DEPTH=4
-GNWR=16
-GNPROBE=4
-GPAGE_BYTES=4096
