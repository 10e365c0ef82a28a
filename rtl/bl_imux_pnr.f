-f rtl/bl_imux.f
-GNUM_PATHS=2
-GDESKEW_WORDS=512
