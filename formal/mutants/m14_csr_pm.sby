# M14: one extra block counter, i <= BLOCK_CNTS against i < BLOCK_CNTS
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# Every register of both copies is compared as an output and both start from
# the same state, as for M07.
#
# The mutant selects element BLOCK_CNTS of block_evt and block_count, which
# slang refuses as an error by default. It is read as a warning here, so the
# selects follow the language rules (no value read, no write made) and the
# dead counter is then removed by opt_clean.
[script]
read_slang -Wno-error=index-oob -D SYNTHESIS --top bl_csr_pm --top bl_csr_pm_mutant bl_pkg.sv bl_csr_pm_counter.sv bl_csr_pm_apb.sv bl_csr_pm_cfg.sv bl_csr_pm_tod.sv bl_csr_pm.sv bl_csr_pm_mutant.sv
proc
memory
opt_clean
expose -dff bl_csr_pm bl_csr_pm_mutant
miter -equiv -flatten -make_assert bl_csr_pm bl_csr_pm_mutant miter
hierarchy -top miter
setundef -init -zero

[files]
rtl/bl_pkg.sv
rtl/ctrl/bl_csr_pm_counter.sv
rtl/ctrl/bl_csr_pm_apb.sv
rtl/ctrl/bl_csr_pm_cfg.sv
rtl/ctrl/bl_csr_pm_tod.sv
rtl/ctrl/bl_csr_pm.sv
mutant/bl_csr_pm_mutant.sv
