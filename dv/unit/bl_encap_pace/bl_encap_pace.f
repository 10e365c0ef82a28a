rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/tx/bl_encap_pace.f
dv/unit/bl_encap_pace/tb_bl_encap_pace.sv
