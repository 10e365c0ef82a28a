# Two resize controllers back to back over a lossy channel, with free failure reports
[tasks]
held
takeover
answers
frame
cover
cover_auto
bound
bound_long

[options]
held: mode prove
held: depth 8
takeover: mode prove
takeover: depth 8
answers: mode bmc
answers: depth 32
frame: mode bmc
frame: depth 38
cover: mode cover
cover: depth 50
cover: skip 30
cover_auto: mode cover
cover_auto: depth 50
cover_auto: skip 30
bound: mode prove
bound: depth 8
bound_long: mode prove
bound_long: depth 8

[engines]
held: smtbmc yices
takeover: smtbmc yices
answers: abc bmc3
frame: abc bmc3
cover: smtbmc yices
cover_auto: smtbmc yices
bound: smtbmc yices
bound_long: smtbmc yices

[script]
held: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_HELD --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
takeover: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_TAKEOVER --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
answers: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_ANSWERS -G FRAME_MIN=8 --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
frame: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_FRAME -G FRAME_MIN=8 --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
cover: read_slang -D FORMAL -D SYNTHESIS -D FV_REPORTS_OFF -G FRAME_MIN=8 --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
cover_auto: read_slang -D FORMAL -D SYNTHESIS -D FV_COVER_AUTO -G FRAME_MIN=8 --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
bound: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_BOUND --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
bound_long: read_slang -D FORMAL -D SYNTHESIS -D FV_CHECK_BOUND -G FRAME_MIN=22 -G FRAME_MAX=31 --top bl_fv_resize bl_pkg.sv bl_resize_check.sv bl_resize_rsp.sv bl_resize_auto.sv bl_resize_ramp.sv bl_resize_status.sv bl_resize_frame.sv bl_resize_hold.sv bl_resize_req.sv bl_resize.sv bl_fv_resize.sv
prep -top bl_fv_resize
# The hold-off after a transmit reset and the commit check's verdict are left
# free, and its slope verdict is cut and assumed to pass. Where the run must
# reach a handshake soon, so are the bring-up flag and the time the check takes.
cutpoint w:g_end[*].u_resize.u_frame.holding_r w:g_end[*].u_resize.u_req.u_check.pass_r w:g_end[*].u_resize.u_req.u_check.slope_ok_r
answers: cutpoint w:g_end[*].u_resize.u_req.started_r w:g_end[*].u_resize.u_req.u_check.iter_r
frame: cutpoint w:g_end[*].u_resize.u_req.started_r w:g_end[*].u_resize.u_req.u_check.iter_r
cover: cutpoint w:g_end[*].u_resize.u_req.started_r w:g_end[*].u_resize.u_req.u_check.iter_r
cover_auto: cutpoint w:g_end[*].u_resize.u_req.started_r w:g_end[*].u_resize.u_req.u_check.iter_r
memory_map
opt -fast

[files]
rtl/bl_pkg.sv
rtl/ctrl/bl_resize_check.sv
rtl/ctrl/bl_resize_rsp.sv
rtl/ctrl/bl_resize_auto.sv
rtl/ctrl/bl_resize_ramp.sv
rtl/ctrl/bl_resize_status.sv
rtl/ctrl/bl_resize_frame.sv
rtl/ctrl/bl_resize_hold.sv
rtl/ctrl/bl_resize_req.sv
rtl/ctrl/bl_resize.sv
formal/bl_fv_resize.sv
