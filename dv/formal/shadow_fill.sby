# Shadow buffer fills: no walk-cache fill leaves for an owner whose squash
# was presented, and every one leaves for a retired owner
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 16
bmc: timeout 660
cover: timeout 300

[engines]
bmc: abc bmc3 -c
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_order_matrix.sv gdt_hit_pick.sv gdt_shadow_promote.sv gdt_shadow_buffer.sv gdt_shadow_fill_fv.sv --top gdt_shadow_fill_fv
prep -top gdt_shadow_fill_fv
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
gdt_shadow_fill_fv.sv
