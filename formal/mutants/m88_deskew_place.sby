# M88: reset value of the placement's watch set, '0 against '1
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# watched_r is read only by snapshot_stale, and only while the placement is
# out of PL_WAIT. It is loaded in every PL_WAIT cycle and held outside it. A
# reset puts the placement in PL_WAIT, and it leaves PL_WAIT at the earliest
# one cycle later, so by then watched_r has been loaded from the same inputs
# in both copies. No output changes.
#
# Every register of both copies except watched_r is compared as an output, at
# the default sizes (8 paths, 512-word frames, 4,096-word buffer). A plain
# compare without watched_r does not close, because the induction may start
# with the two sets apart while a placement is under way. So
# bl_mut_deskew_place is bound into each copy and gives watched_r outside
# PL_WAIT, and zero in it, and that view is compared as well. Induction then
# closes in one step. The copies start from all zeros, and reset is a free
# input.
#
# As a check that the miter can fail, we dropped the PL_WAIT term from
# snapshot_stale in both copies, so that the check also reads watched_r in
# the cycle after a reset. The induction fails, and a bounded run finds
# place_r apart at step 2, where the mutant stays in PL_WAIT for a path that
# moved. With watched_r compared directly and no view, a bounded run finds it
# apart at step 1. With neither, the induction fails and a bounded run to
# step 30 passes.
[script]
read_slang -D SYNTHESIS --top bl_deskew_place --top bl_deskew_place_mutant bl_pkg.sv bl_deskew_place.sv bl_deskew_place_mutant.sv bl_mut_deskew_place.sv
proc

# Otherwise flatten deletes the mutant as an unused module
setattr -mod -unset top
flatten
expose w:u_watch_view.o_watched_seen
expose -dff w:* w:watched_r %d
opt_clean
miter -equiv -flatten -make_assert bl_deskew_place bl_deskew_place_mutant miter
hierarchy -top miter
setundef -init -zero

[files]
rtl/bl_pkg.sv
rtl/rx/bl_deskew_place.sv
mutant/bl_deskew_place_mutant.sv
formal/mutants/bl_mut_deskew_place.sv
