-f rtl/gdt_common.f
-f rtl/gdt_walk.f
dv/unit/walk_cache/tb_walk_cache.sv
