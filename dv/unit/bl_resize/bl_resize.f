rtl/bl_pkg.sv
-f rtl/ctrl/bl_resize.f
+incdir+dv/unit/bl_resize
dv/unit/bl_resize/tb_bl_resize.sv
