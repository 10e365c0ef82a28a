rtl/rx/bl_gmp_demap_fifo.sv
rtl/rx/bl_gmp_demap.sv
