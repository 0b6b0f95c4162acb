-f rtl/gdt_common.f
-f rtl/gdt_walk.f
dv/unit/walk/tb_walk.sv
