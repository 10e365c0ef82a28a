rtl/tx/bl_gmp_map.sv
