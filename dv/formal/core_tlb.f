+incdir+dv/formal
-f rtl/gdt_common.f
-f rtl/gdt_core.f
dv/formal/gdt_core_tlb_fv.sv
