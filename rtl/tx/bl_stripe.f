rtl/tx/bl_stripe_pkg.sv
rtl/tx/bl_stripe.sv
