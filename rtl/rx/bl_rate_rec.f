rtl/rx/bl_rate_rec.sv
