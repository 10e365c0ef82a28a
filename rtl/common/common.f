rtl/common/bl_ram_flops.sv
rtl/common/bl_ram_sp.sv
rtl/common/bl_ram_2slot.sv
rtl/common/bl_fifo_flop.sv
