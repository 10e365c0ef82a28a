rtl/bl_pkg.sv
-f rtl/rx/bl_rate_rec.f
dv/unit/bl_rate_rec/tb_rate_rec.sv
dv/unit/bl_rate_rec/tb_rate_rec_probe.sv
