# Time-of-day arithmetic at small widths against the formulas, saturation included
[tasks]
meas
sample
cover

[options]
meas: mode prove
meas: depth 40
sample: mode prove
sample: depth 40
cover: mode cover
cover: depth 40

[engines]
meas: smtbmc yices
sample: smtbmc yices
cover: smtbmc yices

[script]
meas: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_MEAS --top bl_fv_tod_arith bl_pkg.sv bl_tod_arith.sv bl_fv_tod_arith.sv
sample: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_SAMPLE --top bl_fv_tod_arith bl_pkg.sv bl_tod_arith.sv bl_fv_tod_arith.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top bl_fv_tod_arith bl_pkg.sv bl_tod_arith.sv bl_fv_tod_arith.sv
prep -top bl_fv_tod_arith

[files]
rtl/bl_pkg.sv
rtl/tod/bl_tod_arith.sv
formal/bl_fv_tod_arith.sv
