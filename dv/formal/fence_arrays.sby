# Core arrays at a fence: from the cycle after the leaf applies a symbolic
# scope, the L1s and the shadow buffer hold, answer and promote nothing that
# the scope covers from an older epoch, and a slice record that does still
# carries its old epoch
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 20
bmc: timeout 300
cover: timeout 300

[engines]
bmc: abc bmc3 -c
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_order_matrix.sv gdt_hit_pick.sv gdt_l1_tlb.sv gdt_shadow_promote.sv gdt_shadow_buffer.sv gdt_fence_arrays_fv.sv --top gdt_fence_arrays_fv
prep -top gdt_fence_arrays_fv
memory_map
opt -fast

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/core/gdt_order_matrix.sv
../../rtl/core/gdt_hit_pick.sv
../../rtl/core/gdt_l1_tlb.sv
../../rtl/core/gdt_shadow_promote.sv
../../rtl/core/gdt_shadow_buffer.sv
gdt_fence_arrays_fv.sv
gdt_fv_entry.svh
