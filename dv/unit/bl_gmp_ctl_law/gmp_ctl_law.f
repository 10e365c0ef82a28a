rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/tx/bl_gmp_ctl.f
dv/tlm/bl_tlm_pkg.sv
dv/top/bl_tb_cm_check.sv
dv/unit/bl_gmp_ctl_law/tb_gmp_ctl_law.sv
