-f rtl/gdt_common.f
+incdir+dv/unit/miss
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
dv/unit/miss/tb_miss_ad.sv
