+define+BL_GATE_LEVEL
rtl/bl_pkg.sv
build/pnr/top/cells.v
-f dv/models/models.f
build/pnr/top/netlist_gates.v
syn/gl/bl_imux_top.sv
dv/tlm/bl_tlm_pkg.sv
dv/top/bl_tb_pkg.sv
dv/top/bl_tb_apb.sv
dv/top/bl_tb_client.sv
dv/top/bl_tb_egress.sv
dv/top/bl_tb_line.sv
dv/top/bl_tb_link_mon.sv
dv/top/bl_tb_cm_check.sv
dv/top/bl_tb_tod_source.sv
dv/top/bl_tb_tod_mon.sv
+incdir+dv/top
dv/top/tb_top.sv
