rtl/rx/bl_reasm.sv
