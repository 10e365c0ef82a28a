rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/rx/bl_rx_align.f
-f rtl/rx/bl_deskew.f
dv/unit/bl_deskew/tb_deskew_first.sv
