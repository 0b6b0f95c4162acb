# Walk scheduler at a fence: from the cycle after it applies a symbolic
# scope, every walk result and fill record that the scope covers and that
# holds data read before it carries an older epoch, and the walk caches
# neither hold nor take such an entry
[tasks]
bmc base deep
sticky bmc ctx3
stickycover ctx3
wrap bmc start250
wrapcover start250
cover base

[options]
bmc: mode bmc
deep: depth 18
sticky: depth 12
wrap: depth 14
wrapcover: mode cover
stickycover: mode cover
stickycover: depth 21
wrapcover: depth 21
cover: mode cover
cover: depth 21
bmc: timeout 600
sticky: timeout 300
stickycover: timeout 960
wrap: timeout 300
wrapcover: timeout 660
cover: timeout 540

[engines]
bmc: abc bmc3
cover: smtbmc yices
stickycover: smtbmc yices
wrapcover: smtbmc yices

[script]
base: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_rr_arb.sv gdt_walk_gpa_record.sv gdt_walk_fence.sv gdt_walk_alloc.sv gdt_walk_cache_ports.sv gdt_walk_results.sv gdt_walk_atomic.sv gdt_walk_cache.sv gdt_walk_contexts.sv gdt_walk_scheduler.sv gdt_fence_walk_fv.sv --top gdt_fence_walk_fv
ctx3: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_rr_arb.sv gdt_walk_gpa_record.sv gdt_walk_fence.sv gdt_walk_alloc.sv gdt_walk_cache_ports.sv gdt_walk_results.sv gdt_walk_atomic.sv gdt_walk_cache.sv gdt_walk_contexts.sv gdt_walk_scheduler.sv gdt_fence_walk_fv.sv --top gdt_fence_walk_fv -G Contexts=3
start250: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_rr_arb.sv gdt_walk_gpa_record.sv gdt_walk_fence.sv gdt_walk_alloc.sv gdt_walk_cache_ports.sv gdt_walk_results.sv gdt_walk_atomic.sv gdt_walk_cache.sv gdt_walk_contexts.sv gdt_walk_scheduler.sv gdt_fence_walk_fv.sv --top gdt_fence_walk_fv -G EpochStart=250
prep -top gdt_fence_walk_fv
start250: connect -port $driver$u_dut.u_fence.epoch_q AD 8'b11111010
memory_map
opt -fast
# out-of-range selects leave x bits, which the proof takes as free values
techmap t:$shiftx
opt -fast
setundef -anyseq

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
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
gdt_fv_reset.svh
gdt_fv_driver.svh
gdt_fv_fence.svh
gdt_fv_entry.svh
