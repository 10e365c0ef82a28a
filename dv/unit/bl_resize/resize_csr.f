rtl/bl_pkg.sv
-f rtl/ctrl/bl_resize.f
-f rtl/ctrl/bl_csr_pm.f
dv/unit/bl_resize/tb_resize_csr.sv
