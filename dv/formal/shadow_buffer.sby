# Shadow buffer: nothing of a squashed instruction is promoted, and every
# promotion is triggered by a retired owner
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16
prove: timeout 900
bmc: timeout 1140
cover: timeout 300

[engines]
prove: abc pdr
bmc: abc bmc3 -c
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_order_matrix.sv gdt_hit_pick.sv gdt_shadow_promote.sv gdt_shadow_buffer.sv gdt_shadow_buffer_fv.sv --top gdt_shadow_buffer_fv
prep -top gdt_shadow_buffer_fv
memory_map
opt -fast

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/core/gdt_order_matrix.sv
../../rtl/core/gdt_hit_pick.sv
../../rtl/core/gdt_shadow_promote.sv
../../rtl/core/gdt_shadow_buffer.sv
gdt_shadow_buffer_fv.sv
