rtl/bl_pkg.sv
-f rtl/common/common.f
-f rtl/tx/bl_encap_pace.f
-f rtl/tx/bl_gmp_ctl.f
-f rtl/tx/bl_gmp_map.f
-f rtl/tx/bl_stripe.f
-f rtl/rx/bl_rx_align.f
-f rtl/rx/bl_deskew.f
-f rtl/rx/bl_reasm.f
-f rtl/rx/bl_gmp_demap.f
-f rtl/rx/bl_rate_rec.f
-f rtl/rx/bl_decap.f
-f rtl/ctrl/bl_csr_pm.f
-f rtl/ctrl/bl_resize.f
-f rtl/tod/bl_tod.f
rtl/bl_imux_top.sv
