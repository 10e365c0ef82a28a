# Decision of the automatic shrink at four paths
[tasks]
decision
taken
cover

[options]
decision: mode prove
taken: mode prove
cover: mode cover
cover: depth 30

[engines]
decision: abc pdr
taken: abc pdr
cover: smtbmc yices

[script]
decision: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_DECISION --top bl_fv_resize_auto bl_pkg.sv bl_resize_auto.sv bl_fv_resize_auto.sv
taken: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_TAKEN --top bl_fv_resize_auto bl_pkg.sv bl_resize_auto.sv bl_fv_resize_auto.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top bl_fv_resize_auto bl_pkg.sv bl_resize_auto.sv bl_fv_resize_auto.sv
prep -top bl_fv_resize_auto
memory_map
opt -fast

[files]
rtl/bl_pkg.sv
rtl/ctrl/bl_resize_auto.sv
formal/bl_fv_resize_auto.sv
