-f rtl/gdt_common.f
-f rtl/gdt_walk.f
dv/unit/walker/tb_walker.sv
