rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/rx/bl_deskew.f
formal/bl_fv_deskew.sv
dv/unit/formal_sva/tb_fv_deskew.sv
