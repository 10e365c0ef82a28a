# One erased path per row leaves the merged rows of four paths unchanged
[tasks]
equal
cadence
cover

[options]
equal: mode bmc
equal: depth 32
cadence: mode bmc
cadence: depth 13
cover: mode cover
cover: depth 40

[engines]
equal: abc bmc3
cadence: smtbmc bitwuzla
cover: smtbmc yices

[script]
equal: read_slang -D FORMAL -D SYNTHESIS -D FV_CUT_CHECKS -D FV_DATA_BITS=4 -D FV_FULL_RATE --top bl_fv_rebuild bl_pkg.sv bl_reasm_rebuild.sv bl_reasm_report.sv bl_reasm.sv bl_fv_rebuild.sv
cadence: read_slang -D FORMAL -D SYNTHESIS -D FV_CUT_CHECKS -D FV_DATA_BITS=4 --top bl_fv_rebuild bl_pkg.sv bl_reasm_rebuild.sv bl_reasm_report.sv bl_reasm.sv bl_fv_rebuild.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D FV_CUT_CHECKS -D FV_DATA_BITS=4 -D FV_FULL_RATE --top bl_fv_rebuild bl_pkg.sv bl_reasm_rebuild.sv bl_reasm_report.sv bl_reasm.sv bl_fv_rebuild.sv
prep -top bl_fv_rebuild
# The identifier and JC copy checks are left free in both merges, and the
# harness assumes that they pass on every valid path.
cutpoint w:g_merge[*].u_reasm.id_pass w:g_merge[*].u_reasm.new_crc_ok w:g_merge[*].u_reasm.rep_crc_ok
memory_map
opt -fast

[files]
rtl/bl_pkg.sv
rtl/rx/bl_reasm_rebuild.sv
rtl/rx/bl_reasm_report.sv
rtl/rx/bl_reasm.sv
formal/bl_fv_rebuild.sv
