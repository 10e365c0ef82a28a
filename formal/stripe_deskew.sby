# Deskew passes no stale word as valid and keeps the pointer order, for any skew in range
[tasks]
prove
cover

[options]
mode bmc
prove: depth 44
cover: mode cover
cover: depth 80

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
prep -top bl_fv_deskew
memory_map
opt -fast
techmap
opt -fast

[files]
rtl/bl_pkg.sv
formal/bl_fv_ram_flops.sv
rtl/common/bl_ram_sp.sv
rtl/common/bl_ram_2slot.sv
rtl/rx/bl_deskew_path.sv
rtl/rx/bl_deskew_skew.sv
rtl/rx/bl_deskew_ctl.sv
rtl/rx/bl_deskew.sv
formal/bl_fv_deskew.sv
