-f rtl/gdt_common.f
-f rtl/gdt_shootdown.f
dv/unit/engine/tb_engine.sv
