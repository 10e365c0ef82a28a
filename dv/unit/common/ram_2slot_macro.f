+define+BL_RAM_MACROS
rtl/bl_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
dv/unit/common/tb_ram_2slot.sv
