# Miss handler at a fence: from the cycle after the leaf applies a symbolic
# scope, no refill answer and no miss entry carries a translation that the
# scope covers from an older epoch, and a shadow insert that does still
# carries its old epoch. No walk result from a 512 GiB leaf becomes a shadow
# insert. The drop task checks that a slice answer is dropped exactly for a
# covering scope in A+1 to A+5 or an epoch older than the leaf's after A, and
# a walk result exactly when it is marked, stale or covered in its arrival
# cycle.
[tasks]
bmc base safe
wrap bmc start250 safe
drop bmc base droponly
wrapcover start250
cover base

[options]
bmc: mode bmc
bmc: depth 16
wrapcover: mode cover
wrapcover: depth 20
cover: mode cover
cover: depth 20
bmc: timeout 300
wrap: timeout 300
wrapcover: timeout 300
cover: timeout 300
drop: timeout 300

[engines]
bmc: abc bmc3
cover: smtbmc yices
wrapcover: smtbmc yices

[script]
base: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_insert.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_lookup.sv gdt_miss_result.sv gdt_miss_waiters.sv gdt_miss_entries.sv gdt_miss_walk_req.sv gdt_miss_handler.sv gdt_fence_miss_fv.sv --top gdt_fence_miss_fv
start250: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_insert.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_lookup.sv gdt_miss_result.sv gdt_miss_waiters.sv gdt_miss_entries.sv gdt_miss_walk_req.sv gdt_miss_handler.sv gdt_fence_miss_fv.sv --top gdt_fence_miss_fv -G EpochStart=250
prep -top gdt_fence_miss_fv
memory_map
opt -fast
safe: chformal -assert -remove c:*f_slice_drop* c:*f_walk_drop*
droponly: chformal -assert -remove c:*f_entries_clean* c:*f_refill_clean* c:*f_insert_stale* c:*f_huge_uncached*

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/common/gdt_onehot_index.sv
../../rtl/core/gdt_miss_oldest.sv
../../rtl/core/gdt_miss_insert.sv
../../rtl/core/gdt_miss_refill.sv
../../rtl/core/gdt_miss_answer.sv
../../rtl/core/gdt_miss_lookup.sv
../../rtl/core/gdt_miss_result.sv
../../rtl/core/gdt_miss_waiters.sv
../../rtl/core/gdt_miss_entries.sv
../../rtl/core/gdt_miss_walk_req.sv
../../rtl/core/gdt_miss_handler.sv
gdt_fence_miss_fv.sv
gdt_fv_reset.svh
gdt_fv_driver.svh
gdt_fv_fence.svh
gdt_fv_entry.svh
