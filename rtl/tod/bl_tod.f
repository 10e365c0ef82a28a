rtl/tod/bl_tod_arith.sv
