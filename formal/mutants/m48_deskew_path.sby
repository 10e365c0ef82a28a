# M48: reset value of the delayed run start, '0 against '1
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

# start_d_r is a one-cycle copy of start_r, and its only reader is run_ok,
# which also needs confirmed_d_r. Every register of both copies except
# start_d_r is compared as an output, at the default sizes. One step of
# induction is not enough, because it may start with start_d_r apart and
# confirmed_d_r set. Two steps close it: in the second, start_d_r either holds
# the agreeing start_r or was reset together with confirmed_d_r.
#
# The read register of the buffer RAM is cut to an input shared by the two
# copies, and the array drops out. This is sound because nothing on the
# RAM's write or read side reads start_d_r. The requests come from the row
# registers, the pair logic and the bl_ram_2slot holding registers, which are
# all compared, and from i_rd_req and i_rd_row. So both RAMs see the same
# writes and reads in every cycle and return the same data.
#
# The proof assumes that the RAM arrays and the registers without reset
# power up alike in the two copies. The copies start from all zeros, which
# loses nothing, because any common start state agrees in every compared
# register for the first two cycles and the step holds from there. Reset is a
# free input and may come in any cycle.
#
# As a check that the miter can fail, we dropped confirmed_d_r from run_ok in
# the mutant copy only, and then both guards from run_ok in both copies, so
# that the copies differ only in the reset value. The induction fails in both
# cases, and a bounded run finds o_valid apart at step 3 and step 2.
[script]
read_slang -D SYNTHESIS --top bl_deskew_path --top bl_deskew_path_mutant bl_pkg.sv bl_ram_flops.sv bl_ram_sp.sv bl_ram_2slot.sv bl_deskew_path.sv bl_deskew_path_mutant.sv
proc

# Otherwise flatten deletes the mutant as an unused module
setattr -mod -unset top
flatten
expose -input w:u_buffer.u_ram.u_flops.rdata_r
expose -dff w:* w:start_d_r %d
opt_clean
memory
opt_clean
miter -equiv -flatten -make_assert bl_deskew_path bl_deskew_path_mutant miter
hierarchy -top miter
setundef -init -zero

[files]
rtl/bl_pkg.sv
rtl/common/bl_ram_flops.sv
rtl/common/bl_ram_sp.sv
rtl/common/bl_ram_2slot.sv
rtl/rx/bl_deskew_path.sv
mutant/bl_deskew_path_mutant.sv
