+incdir+dv/formal
-f rtl/gdt_common.f
-f rtl/gdt_shootdown.f
dv/formal/gdt_fence_engine_fv.sv
