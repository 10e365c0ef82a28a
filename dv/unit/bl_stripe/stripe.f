rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/tx/bl_stripe.f
dv/tlm/bl_tlm_pkg.sv
dv/unit/bl_stripe/tb_stripe.sv
