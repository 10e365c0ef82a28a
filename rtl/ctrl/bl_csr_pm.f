rtl/ctrl/bl_csr_pm_counter.sv
rtl/ctrl/bl_csr_pm_apb.sv
rtl/ctrl/bl_csr_pm_cfg.sv
rtl/ctrl/bl_csr_pm_tod.sv
rtl/ctrl/bl_csr_pm.sv
