-f rtl/gdt_common.f
dv/unit/xlate/tb_xlate.sv
