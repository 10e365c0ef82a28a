# M07: one extra pass of the word rotation, q <= BEAT_WORDS against q < BEAT_WORDS
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# Every register of both copies is compared as an output, so induction closes
# in one step. Both copies start from the same state, all zeros, because the
# step itself holds from any state in which the registers agree.
[script]
read_slang -D SYNTHESIS --top bl_encap_pace_pack --top bl_encap_pace_pack_mutant bl_pkg.sv bl_encap_pace_pkg.sv bl_fifo_flop.sv bl_encap_pace_pack.sv bl_encap_pace_pack_mutant.sv
proc
memory
opt_clean
expose -dff bl_encap_pace_pack bl_encap_pace_pack_mutant
miter -equiv -flatten -make_assert bl_encap_pace_pack bl_encap_pace_pack_mutant miter
hierarchy -top miter
setundef -init -zero

[files]
rtl/bl_pkg.sv
rtl/tx/bl_encap_pace_pkg.sv
rtl/common/bl_fifo_flop.sv
rtl/tx/bl_encap_pace_pack.sv
mutant/bl_encap_pace_pack_mutant.sv
