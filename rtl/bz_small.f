-f rtl/bz_full.f
-GARRAY_ROWS=4
-GARRAY_COLS=4
-GGLB_BANKS=4
-GPPU_LANES=8
