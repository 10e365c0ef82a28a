rtl/bl_pkg.sv
rtl/ctrl/bl_csr_pm_counter.sv
dv/unit/bl_csr_pm/tb_csr_pm_counter.sv
