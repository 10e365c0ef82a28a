rtl/bl_pkg.sv
dv/tlm/bl_tlm_pkg.sv
dv/tlm/tb_tlm_selftest.sv
