# Every mapper frame carries exactly Cm data entities, in container order
[tasks]
count
order
order_stall

[options]
mode bmc
count: depth 44
order: depth 22
order_stall: depth 20

[engines]
count: abc bmc3
order: smtbmc yices
order_stall: smtbmc yices

[script]
count: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_MARKER -D FV_RAM_ROWS=16 -D FV_READY -D FV_NO_ORDER --top bl_fv_gmp_map bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_gmp_map.sv bl_fv_gmp_map.sv
order: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_ROWS=16 -D FV_READY -D FV_NO_COUNT --top bl_fv_gmp_map bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_gmp_map.sv bl_fv_gmp_map.sv
order_stall: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_ROWS=16 -D FV_NO_COUNT --top bl_fv_gmp_map bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_gmp_map.sv bl_fv_gmp_map.sv
prep -top bl_fv_gmp_map
# The stall task frees the lane values, so the order must hold for any data pattern
order_stall: cutpoint w:u_dut.s1_value_r %ci1 w:* %d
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
formal/bl_fv_gmp_map.sv
