# Walk scheduler at a fence: from the cycle after it applies a symbolic
# scope, every walk result and fill record that the scope covers and that
# holds data read before it carries an older epoch, and the walk caches
# neither hold nor take such an entry
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 20
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_rr_arb.sv gdt_walk_gpa_record.sv gdt_walk_fence.sv gdt_walk_alloc.sv gdt_walk_cache_ports.sv gdt_walk_results.sv gdt_walk_atomic.sv gdt_walk_cache.sv gdt_walk_contexts.sv gdt_walk_scheduler.sv gdt_fence_walk_fv.sv --top gdt_fence_walk_fv
prep -top gdt_fence_walk_fv
memory_map
opt -fast
# out-of-range selects leave x bits, which the proof takes as free values
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/common/gdt_rr_arb.sv
../../rtl/walk/gdt_walk_gpa_record.sv
../../rtl/walk/gdt_walk_fence.sv
../../rtl/walk/gdt_walk_alloc.sv
../../rtl/walk/gdt_walk_cache_ports.sv
../../rtl/walk/gdt_walk_results.sv
../../rtl/walk/gdt_walk_atomic.sv
../../rtl/walk/gdt_walk_cache.sv
../../rtl/walk/gdt_walk_contexts.sv
../../rtl/walk/gdt_walk_scheduler.sv
gdt_fence_walk_fv.sv
