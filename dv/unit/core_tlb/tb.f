-f rtl/gdt_common.f
-f rtl/gdt_core.f
dv/unit/core_tlb/tb_core_tlb.sv
