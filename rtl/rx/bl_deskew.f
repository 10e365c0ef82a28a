rtl/rx/bl_deskew_path.sv
rtl/rx/bl_deskew_skew.sv
rtl/rx/bl_deskew_place.sv
rtl/rx/bl_deskew_ctl.sv
rtl/rx/bl_deskew.sv
