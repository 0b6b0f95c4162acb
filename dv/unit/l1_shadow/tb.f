-f rtl/gdt_common.f
+incdir+dv/unit/l1_shadow
rtl/core/gdt_order_matrix.sv
rtl/core/gdt_hit_pick.sv
rtl/core/gdt_l1_tlb.sv
rtl/core/gdt_shadow_promote.sv
rtl/core/gdt_shadow_buffer.sv
dv/unit/l1_shadow/tb_l1_shadow.sv
