# The demapper returns the container stream the mapper was given
[options]
mode bmc
depth 32

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_ROWS=16 -D FV_READY --top bl_fv_map_demap bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_gmp_map.sv bl_gmp_demap_fifo.sv bl_gmp_demap.sv bl_fv_map_demap.sv
prep -top bl_fv_map_demap
memory_map
opt -fast
techmap
opt -fast

[files]
rtl/bl_pkg.sv
formal/bl_fv_ram_flops.sv
rtl/common/bl_ram_sp.sv
rtl/common/bl_ram_2slot.sv
rtl/tx/bl_gmp_map.sv
rtl/rx/bl_gmp_demap_fifo.sv
rtl/rx/bl_gmp_demap.sv
formal/bl_fv_map_demap.sv
