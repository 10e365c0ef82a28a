# Deskew passes no stale word as valid, keeps the pointer order and places R
# no later than the latest path less the guard
[tasks]
place
cover
rows
rows_cover
gaps
jumps
jumps_cover

[options]
place: mode bmc
place: depth 44
cover: mode cover
cover: depth 75
cover: skip 50
rows: mode prove
rows: depth 6
gaps: mode prove
gaps: depth 6
rows_cover: mode cover
rows_cover: depth 50
rows_cover: skip 40
# Depth 53 reaches a placement after a realignment (step 52), whose snapshot
# a jump can void
jumps: mode bmc
jumps: depth 53
jumps_cover: mode cover
jumps_cover: depth 62
jumps_cover: skip 30

[engines]
place: abc bmc3
cover: smtbmc yices
rows: smtbmc bitwuzla
gaps: smtbmc bitwuzla
rows_cover: smtbmc yices
jumps: abc bmc3
jumps_cover: smtbmc yices

[script]
place: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK -D FV_START_EITHER=22 -D FV_FULL_RATE --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
rows: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_ANY_SKEW -D FV_ANY_LOCK -D FV_ANY_REALIGN -D FV_FREE_PLACE -D FV_INVARIANTS --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
gaps: read_slang -G FREE_GAPS=1 -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_ANY_SKEW -D FV_ANY_LOCK -D FV_ANY_REALIGN -D FV_FREE_PLACE -D FV_INVARIANTS --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
rows_cover: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_ANY_SKEW -D FV_ANY_LOCK -D FV_ANY_REALIGN -D FV_FREE_PLACE --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
jumps: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK -D FV_START_EITHER=22 -D FV_FULL_RATE -D FV_SEQ_JUMPS -D FV_FREE_REALIGN -D FV_PLACE_AHEAD --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
jumps_cover: read_slang -D FORMAL -D SYNTHESIS -D FV_RAM_REBUILD -D FV_QUICK_LOCK -D FV_START_EITHER=22 -D FV_FULL_RATE -D FV_SEQ_JUMPS -D FV_FREE_REALIGN -D FV_PLACE_AHEAD --top bl_fv_deskew bl_pkg.sv bl_fv_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_skew.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew.sv bl_fv_deskew.sv
# The writers' next sequence numbers are free, and must be cut before prep
# folds the undriven value.
jumps: cutpoint w:jump_seq
jumps_cover: cutpoint w:jump_seq
prep -top bl_fv_deskew
# The placement's result and the skew checks that allow a hold are left free
# for the row proofs, so that they hold wherever R is placed. The gaps task
# adds free pauses and confirmations to the writers.
rows: cutpoint w:u_dut.u_ctl.u_place.place_r_pos w:u_dut.u_ctl.u_place.delay_r w:u_dut.u_ctl.u_place.place_ok_r w:u_dut.u_skew.o_fit_members w:u_dut.u_skew.o_fit_standby
gaps: cutpoint w:u_dut.u_ctl.u_place.place_r_pos w:u_dut.u_ctl.u_place.delay_r w:u_dut.u_ctl.u_place.place_ok_r w:u_dut.u_skew.o_fit_members w:u_dut.u_skew.o_fit_standby
rows_cover: cutpoint w:u_dut.u_ctl.u_place.place_r_pos w:u_dut.u_ctl.u_place.delay_r w:u_dut.u_ctl.u_place.place_ok_r w:u_dut.u_skew.o_fit_members w:u_dut.u_skew.o_fit_standby
# The jump tasks free the realignment and R, which the placement only reads
# through the snapshot's base and the back-over rule.
jumps: cutpoint w:u_dut.u_ctl.realign w:u_dut.u_ctl.ptr_r
jumps_cover: cutpoint w:u_dut.u_ctl.realign w:u_dut.u_ctl.ptr_r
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
rtl/rx/bl_deskew_place.sv
rtl/rx/bl_deskew_ctl.sv
rtl/rx/bl_deskew.sv
formal/bl_fv_deskew.sv
