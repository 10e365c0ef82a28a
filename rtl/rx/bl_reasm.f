rtl/rx/bl_reasm_rebuild.sv
rtl/rx/bl_reasm_report.sv
rtl/rx/bl_reasm.sv
