rtl/bl_pkg.sv
rtl/tod/bl_tod_arith.sv
dv/unit/bl_tod/tb_tod_arith.sv
