rtl/rx/bl_decap_delin.sv
rtl/rx/bl_decap_extract.sv
rtl/rx/bl_decap_queue.sv
rtl/rx/bl_decap.sv
