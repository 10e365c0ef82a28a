rtl/bl_pkg.sv
rtl/tod/bl_tod_arith.sv
formal/bl_fv_tod_arith.sv
dv/unit/formal_sva/tb_fv_tod_arith.sv
