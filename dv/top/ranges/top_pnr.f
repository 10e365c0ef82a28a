+define+BL_RAM_MACROS
-f dv/models/models.f
-f rtl/bl_imux.f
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
dv/unit/bl_rate_rec/tb_rate_rec_probe.sv
+incdir+dv/top
dv/top/tb_top.sv
