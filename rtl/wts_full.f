-GNUM_PORTS=12
-GNUM_CELLS=8192
-GFAST_PORT_BASE=8
-f rtl/wts_rtl.f
