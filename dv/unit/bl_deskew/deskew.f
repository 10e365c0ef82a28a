rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/rx/bl_rx_align.f
-f rtl/rx/bl_deskew.f
+incdir+dv/unit/bl_deskew
dv/unit/bl_deskew/tb_deskew.sv
