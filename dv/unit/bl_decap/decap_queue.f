rtl/bl_pkg.sv
-f rtl/common/common.f
rtl/rx/bl_decap_queue.sv
dv/unit/bl_decap/tb_decap_queue.sv
