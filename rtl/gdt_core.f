rtl/core/gdt_order_matrix.sv
rtl/core/gdt_hit_pick.sv
rtl/core/gdt_l1_tlb.sv
rtl/core/gdt_shadow_promote.sv
rtl/core/gdt_shadow_buffer.sv
rtl/core/gdt_fence_slot.sv
rtl/core/gdt_miss_oldest.sv
rtl/core/gdt_miss_insert.sv
rtl/core/gdt_miss_refill.sv
rtl/core/gdt_miss_answer.sv
rtl/core/gdt_miss_lookup.sv
rtl/core/gdt_miss_result.sv
rtl/core/gdt_miss_waiters.sv
rtl/core/gdt_miss_entries.sv
rtl/core/gdt_miss_walk_req.sv
rtl/core/gdt_miss_handler.sv
rtl/core/gdt_core_tlb.sv
