-f rtl/gdt_common.f
-f rtl/gdt_core.f
dv/formal/gdt_shadow_fill_fv.sv
