rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/tx/bl_gmp_map.f
-f rtl/rx/bl_gmp_demap.f
formal/bl_fv_gmp_map.sv
formal/bl_fv_map_demap.sv
dv/unit/formal_sva/tb_fv_map.sv
