+incdir+dv/formal
-f rtl/gdt_common.f
-f rtl/gdt_walk.f
dv/formal/gdt_fence_walk_fv.sv
