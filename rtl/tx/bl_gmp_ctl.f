rtl/tx/bl_gmp_ctl.sv
