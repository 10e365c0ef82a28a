rtl/bl_pkg.sv
-f rtl/rx/bl_reasm.f
formal/bl_fv_rebuild.sv
dv/unit/formal_sva/tb_fv_rebuild.sv
