-GNUM_PORTS=4
-GNUM_CELLS=1024
-GFAST_PORT_BASE=2
-f rtl/wts_rtl.f
