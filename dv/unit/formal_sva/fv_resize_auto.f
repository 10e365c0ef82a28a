rtl/bl_pkg.sv
rtl/ctrl/bl_resize_auto.sv
formal/bl_fv_resize_auto.sv
dv/unit/formal_sva/tb_fv_resize_auto.sv
