rtl/tx/bl_encap_pace_pkg.sv
rtl/tx/bl_encap_pace_wr.sv
rtl/tx/bl_encap_pace_rd.sv
rtl/tx/bl_encap_pace_pack.sv
rtl/tx/bl_encap_pace.sv
