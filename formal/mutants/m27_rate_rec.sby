# M27: the low clamp of the DDA rate, < 0 against <= 0
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bl_mut_rate_rec bl_pkg.sv bl_rate_rec.sv bl_rate_rec_mutant.sv bl_mut_rate_rec.sv
prep -top bl_mut_rate_rec

[files]
rtl/bl_pkg.sv
rtl/rx/bl_rate_rec.sv
mutant/bl_rate_rec_mutant.sv
formal/mutants/bl_mut_rate_rec.sv
