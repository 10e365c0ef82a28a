# Time-of-day receive half at two paths: a measurement never pairs stamps of two time frames
[tasks]
pair

[options]
pair: mode prove
pair: depth 8

[engines]
pair: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top bl_fv_tod_pair bl_pkg.sv bl_tod_rx.sv bl_fv_tod_pair.sv
prep -top bl_fv_tod_pair

[files]
rtl/bl_pkg.sv
rtl/tod/bl_tod_rx.sv
formal/bl_fv_tod_pair.sv
