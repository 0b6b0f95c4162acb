+incdir+dv/formal
-f rtl/gdt_common.f
-f rtl/gdt_slice.f
dv/formal/gdt_fence_slice_fv.sv
