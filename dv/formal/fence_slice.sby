# L2 slice at a fence: from the cycle after the slice applies a symbolic
# scope, every hit that returns a translation the scope covers from an
# older epoch carries an epoch older than the scope's, and no answer carries
# an epoch newer than the slice's own
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 20
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_ram_1p_fv.sv gdt_fifo.sv gdt_rr_arb.sv gdt_slice_filter.sv gdt_slice_promo.sv gdt_slice_fill.sv gdt_l2_slice.sv gdt_fence_slice_fv.sv --top gdt_fence_slice_fv
prep -top gdt_fence_slice_fv
memory_map
opt -fast

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
gdt_ram_1p_fv.sv
../../rtl/common/gdt_fifo.sv
../../rtl/common/gdt_rr_arb.sv
../../rtl/slice/gdt_slice_filter.sv
../../rtl/slice/gdt_slice_promo.sv
../../rtl/slice/gdt_slice_fill.sv
../../rtl/slice/gdt_l2_slice.sv
gdt_fence_slice_fv.sv
