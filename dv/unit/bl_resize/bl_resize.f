rtl/bl_pkg.sv
-f rtl/ctrl/bl_resize.f
dv/unit/bl_resize/tb_bl_resize.sv
