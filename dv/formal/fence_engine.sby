# Shootdown engine: a fence is done only after every leaf acknowledged a
# group that ended with or after its scope, each scope goes down once, and
# the flits number the epochs one by one
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
prove: timeout 300
cover: timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_shootdown_engine.sv gdt_fence_engine_fv.sv --top gdt_fence_engine_fv
prep -top gdt_fence_engine_fv

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/shootdown/gdt_shootdown_engine.sv
gdt_fence_engine_fv.sv
gdt_fv_reset.svh
gdt_fv_driver.svh
