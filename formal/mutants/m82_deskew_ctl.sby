# M82: clear of the no-pair count, !i_rst_n || realign against !i_rst_n && realign
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# The mutant no longer clears starve_r on reset or a realignment alone. Both
# also clear placed_r and aligned_r, so in the cycle after, starve_r may be
# apart while neither flag is set, and !aligned_r clears it in both copies at
# the next edge. Its only reader is the realignment, which is gated by
# placed_r, so no output changes.
#
# Every register of both copies except starve_r is compared as an output, at
# the formal size (2 paths, 16-word frames, 32-word buffer). A plain compare
# without starve_r does not close, because the induction may start with the
# counts apart while aligned, and they show only once one reaches
# STARVE_CYCLES. So bl_mut_deskew_ctl is bound into each copy and gives the
# count whenever placed_r or aligned_r is set, and zero otherwise, and that
# view is compared as well. Induction then closes in one step. The copies
# start from all zeros, and reset is a free input.
#
# As a check that the miter can fail, we also dropped !aligned_r from the
# mutant line. The induction fails, and a bounded run finds the views apart
# at step 33, the first placement after reset. With the view taken only while
# placed_r and aligned_r are both set, or with no view, the induction fails.
[script]
read_slang -D SYNTHESIS -G NUM_PATHS=2 -G FRAME_WORDS=16 -G DESKEW_WORDS=32 --top bl_deskew_ctl --top bl_deskew_ctl_mutant bl_pkg.sv bl_deskew_place.sv bl_deskew_ctl.sv bl_deskew_ctl_mutant.sv bl_mut_deskew_ctl.sv
proc

# Otherwise flatten deletes the mutant as an unused module
setattr -mod -unset top
flatten
expose w:u_starve_view.o_starve_seen
expose -dff w:* w:starve_r %d
opt_clean
miter -equiv -flatten -make_assert bl_deskew_ctl bl_deskew_ctl_mutant miter
hierarchy -top miter
setundef -init -zero

[files]
rtl/bl_pkg.sv
rtl/rx/bl_deskew_place.sv
rtl/rx/bl_deskew_ctl.sv
mutant/bl_deskew_ctl_mutant.sv
formal/mutants/bl_mut_deskew_ctl.sv
