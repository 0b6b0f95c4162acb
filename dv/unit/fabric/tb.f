-f rtl/gdt_common.f
-f rtl/gdt_shootdown.f
dv/unit/fabric/tb_fabric.sv
