rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/tx/bl_gmp_map.f
-f dv/models/models.f
dv/tlm/bl_tlm_pkg.sv
dv/unit/bl_gmp_map/tb_gmp_map.sv
