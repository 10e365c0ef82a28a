rtl/rx/bl_rx_align.sv
