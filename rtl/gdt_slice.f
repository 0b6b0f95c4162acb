+incdir+rtl/slice
rtl/common/gdt_ram_1p.sv
rtl/slice/gdt_slice_filter.sv
rtl/slice/gdt_slice_promo.sv
rtl/slice/gdt_slice_fill.sv
rtl/slice/gdt_slice_book.sv
rtl/slice/gdt_slice_probe.sv
rtl/slice/gdt_l2_slice.sv
rtl/slice/gdt_slice_xbar.sv
