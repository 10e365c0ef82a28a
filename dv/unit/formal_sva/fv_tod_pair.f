rtl/bl_pkg.sv
rtl/tod/bl_tod_rx.sv
formal/bl_fv_tod_pair.sv
dv/unit/formal_sva/tb_fv_tod_pair.sv
