# M67: one extra level of the fullest-fill tree, level <= PAIR_LEVELS against level < PAIR_LEVELS
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# The extra level runs its inner loop while i < PAIRS >> (PAIR_LEVELS + 1),
# which is zero because PAIRS is 2 to the power PAIR_LEVELS, so it writes
# nothing. Every register of both copies is compared as an output, at the
# default sizes, so induction closes in one step as for M53.
#
# The eight path FIFOs as registers made the proof take minutes, so the read
# data of each FIFO is cut to an input shared by the two copies and the
# arrays drop out. Each FIFO's push and write data are compared as outputs
# too, and its pointers are among the registers, so the proof itself shows
# that both copies write the same words to the same places and read the same
# places. This assumes that the arrays power up alike.
[script]
read_slang -D SYNTHESIS --top bl_stripe --top bl_stripe_mutant bl_pkg.sv bl_stripe_pkg.sv bl_fifo_flop.sv bl_stripe.sv bl_stripe_mutant.sv
proc

# Otherwise flatten deletes the mutant as an unused module
setattr -mod -unset top
flatten
expose -input w:*u_fifo.o_data
expose w:*u_fifo.i_push w:*u_fifo.i_data
opt_clean
memory
opt_clean
expose -dff
miter -equiv -flatten -make_assert bl_stripe bl_stripe_mutant miter
hierarchy -top miter
setundef -init -zero

[files]
rtl/bl_pkg.sv
rtl/tx/bl_stripe_pkg.sv
rtl/common/bl_fifo_flop.sv
rtl/tx/bl_stripe.sv
mutant/bl_stripe_mutant.sv
