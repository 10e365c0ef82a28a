rtl/tod/bl_tod_arith.sv
rtl/tod/bl_tod_tx.sv
rtl/tod/bl_tod_rx.sv
rtl/tod/bl_tod.sv
