-f rtl/bl_imux.f
-GNUM_PATHS=2
-GFRAME_WORDS=16
-GDESKEW_WORDS=32
