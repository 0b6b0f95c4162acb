-f rtl/gdt_common.f
-f rtl/gdt_shootdown.f
dv/unit/tree/tb_tree.sv
