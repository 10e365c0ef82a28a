# Deskew passes no stale word as valid and keeps the pointer order
[tasks]
place
cover
rows_late
rows_early

[options]
place: mode bmc
place: depth 44
cover: mode cover
cover: depth 75
cover: skip 50
rows_late: mode bmc
rows_late: depth 72
rows_early: mode bmc
rows_early: depth 66

[engines]
place: abc bmc3
cover: smtbmc yices
rows_late: abc bmc3
rows_early: abc bmc3

[script]
place: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK -D FV_START_EITHER=22 -D FV_FULL_RATE --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
rows_late: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK -D FV_START_SKEW=22 -D FV_FULL_RATE_CYCLES=56 --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
rows_early: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK -D FV_START_SKEW=-22 -D FV_FULL_RATE_CYCLES=50 --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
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
