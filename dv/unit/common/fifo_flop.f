rtl/bl_pkg.sv
-f rtl/common/common.f
dv/unit/common/tb_fifo_flop.sv
