# M22: reset value of the frame-period accumulator, '0 against '1
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top bl_mut_gmp_ctl bl_pkg.sv bl_gmp_ctl.sv bl_gmp_ctl_mutant.sv bl_mut_gmp_ctl.sv
prep -top bl_mut_gmp_ctl

[files]
rtl/bl_pkg.sv
rtl/tx/bl_gmp_ctl.sv
mutant/bl_gmp_ctl_mutant.sv
formal/mutants/bl_mut_gmp_ctl.sv
