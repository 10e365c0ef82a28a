rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/rx/bl_gmp_demap.f
dv/tlm/bl_tlm_pkg.sv
dv/unit/bl_gmp_demap/tb_gmp_demap.sv
