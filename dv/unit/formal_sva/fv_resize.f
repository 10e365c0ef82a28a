rtl/bl_pkg.sv
-f rtl/ctrl/bl_resize.f
formal/bl_fv_resize.sv
dv/unit/formal_sva/tb_fv_resize.sv
