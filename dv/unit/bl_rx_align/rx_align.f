rtl/bl_pkg.sv
-f rtl/rx/bl_rx_align.f
dv/tlm/bl_tlm_pkg.sv
dv/unit/bl_rx_align/tb_rx_align.sv
