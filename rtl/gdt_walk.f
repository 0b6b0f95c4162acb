rtl/walk/gdt_walker.sv
rtl/walk/gdt_axi_master.sv
rtl/walk/gdt_walk_gpa_record.sv
rtl/walk/gdt_walk_fence.sv
rtl/walk/gdt_walk_alloc.sv
rtl/walk/gdt_walk_cache_ports.sv
rtl/walk/gdt_walk_results.sv
rtl/walk/gdt_walk_atomic.sv
rtl/walk/gdt_walk_contexts.sv
rtl/walk/gdt_walk_scheduler.sv
rtl/walk/gdt_walk_cache.sv
rtl/walk/gdt_walk_unit.sv
