+incdir+dv/formal
-f rtl/gdt_common.f
-f rtl/gdt_core.f
dv/formal/gdt_fence_arrays_fv.sv
