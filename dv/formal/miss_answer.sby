# Refill lane: a walk answer that waits loses at most one cycle to each
# other waiter, each fence answer a full queue can owe and each scope
[tasks]
prove
release
cover

[options]
prove: mode prove
prove: depth 4
release: mode prove
release: depth 4
cover: mode cover
cover: depth 20
prove: timeout 300
release: timeout 1200
cover: timeout 300

[engines]
prove: smtbmc yices
release: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_answer_fv.sv --top gdt_miss_answer_fv
cover: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_answer_fv.sv --top gdt_miss_answer_fv
release: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_onehot_index.sv gdt_miss_oldest.sv gdt_miss_refill.sv gdt_miss_answer.sv gdt_miss_answer_fv.sv --top gdt_miss_answer_fv -G Entries=8 -G Waiters=16 --unroll-limit=20000
prep -top gdt_miss_answer_fv

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
../../rtl/common/gdt_onehot_index.sv
../../rtl/core/gdt_miss_oldest.sv
../../rtl/core/gdt_miss_refill.sv
../../rtl/core/gdt_miss_answer.sv
gdt_miss_answer_fv.sv
gdt_fv_reset.svh
gdt_fv_driver.svh
