-f rtl/lsu.f
-GVLEN=4096
-GLANES=8
-GELEN=64
-GNRD=64
-GSQ_DEPTH=64
-GWCB_DEPTH=8
-GNWR=64
-GNPROBE=8
-GPAGE_BYTES=4096
