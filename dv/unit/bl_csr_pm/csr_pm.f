rtl/bl_pkg.sv
-f rtl/ctrl/bl_csr_pm.f
dv/unit/bl_csr_pm/tb_csr_pm.sv
