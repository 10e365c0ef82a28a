rtl/bl_pkg.sv
-f rtl/tod/bl_tod.f
dv/unit/bl_tod/tb_tod.sv
