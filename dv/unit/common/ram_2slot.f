rtl/bl_pkg.sv
-f rtl/common/common.f
dv/unit/common/tb_ram_2slot.sv
