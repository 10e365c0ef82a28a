rtl/bl_pkg.sv
-f rtl/rx/bl_reasm.f
dv/tlm/bl_tlm_pkg.sv
dv/unit/bl_reasm/tb_reasm.sv
