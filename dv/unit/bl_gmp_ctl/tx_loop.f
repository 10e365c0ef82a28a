rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/tx/bl_gmp_ctl.f
-f rtl/tx/bl_gmp_map.f
-f rtl/tx/bl_stripe.f
dv/tlm/bl_tlm_pkg.sv
dv/unit/bl_gmp_ctl/tb_tx_loop.sv
