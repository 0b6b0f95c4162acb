# Walk cache: lookups never change the entries or the replacement pointer,
# only a landing fill or a scope does, and a scope alone only clears
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
prove: timeout 300
cover: timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_walk_cache.sv gdt_walk_cache_fv.sv --top gdt_walk_cache_fv
prep -top gdt_walk_cache_fv
memory_map
opt -fast

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/walk/gdt_walk_cache.sv
gdt_walk_cache_fv.sv
gdt_fv_reset.svh
gdt_fv_driver.svh
