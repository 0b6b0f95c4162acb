# L2 slice at a fence: from the cycle after the slice applies a symbolic
# scope, every hit that returns a translation the scope covers from an
# older epoch carries an epoch older than the scope's, and no answer carries
# an epoch newer than the slice's own
[tasks]
bmc base
wrap bmc start250
wrapcover start250
cover base

[options]
bmc: mode bmc
bmc: depth 17
wrapcover: mode cover
wrapcover: depth 20
cover: mode cover
cover: depth 20
bmc: timeout 3180
wrapcover: timeout 300
cover: timeout 300

[engines]
bmc: abc bmc3 -c
cover: smtbmc yices
wrapcover: smtbmc yices

[script]
base: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_ram_1p_fv.sv gdt_fifo.sv gdt_rr_arb.sv gdt_slice_filter.sv gdt_slice_promo.sv gdt_slice_fill.sv gdt_slice_book.sv gdt_slice_probe.sv gdt_l2_slice.sv gdt_fence_slice_fv.sv --top gdt_fence_slice_fv
start250: read_slang -D FORMAL -D SYNTHESIS gdt_pkg.sv gdt_xlate_pkg.sv gdt_ram_1p_fv.sv gdt_fifo.sv gdt_rr_arb.sv gdt_slice_filter.sv gdt_slice_promo.sv gdt_slice_fill.sv gdt_slice_book.sv gdt_slice_probe.sv gdt_l2_slice.sv gdt_fence_slice_fv.sv --top gdt_fence_slice_fv -G EpochStart=250
prep -top gdt_fence_slice_fv
start250: connect -port $driver$u_dut.u_filter.epoch_q AD 8'b11111010
memory_map
opt -fast

[files]
../../rtl/pkg/gdt_pkg.sv
../../rtl/pkg/gdt_xlate_pkg.sv
../../rtl/pkg/gdt_tree_table.svh
gdt_ram_1p_fv.sv
../../rtl/common/gdt_fifo.sv
../../rtl/common/gdt_rr_arb.sv
../../rtl/slice/gdt_slice_filter.sv
../../rtl/slice/gdt_slice_promo.sv
../../rtl/slice/gdt_slice_fill.sv
../../rtl/slice/gdt_slice_functions.svh
../../rtl/slice/gdt_slice_book.sv
../../rtl/slice/gdt_slice_probe.sv
../../rtl/slice/gdt_l2_slice.sv
gdt_fence_slice_fv.sv
gdt_fv_reset.svh
gdt_fv_driver.svh
gdt_fv_fence.svh
gdt_fv_entry.svh
