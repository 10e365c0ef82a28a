rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/rx/bl_decap.f
dv/tlm/bl_tlm_pkg.sv
dv/tlm/tb_tlm_delin.sv
