rtl/ctrl/bl_resize_check.sv
rtl/ctrl/bl_resize_rsp.sv
rtl/ctrl/bl_resize_auto.sv
rtl/ctrl/bl_resize_ramp.sv
rtl/ctrl/bl_resize_status.sv
rtl/ctrl/bl_resize_frame.sv
rtl/ctrl/bl_resize_hold.sv
rtl/ctrl/bl_resize_req.sv
rtl/ctrl/bl_resize.sv
