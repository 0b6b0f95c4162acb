-f rtl/gdt_common.f
-f rtl/gdt_shootdown.f
dv/unit/switch/tb_switch.sv
