-f rtl/gdt_common.f
-f rtl/gdt_slice.f
dv/unit/slice/tb_slice.sv
dv/unit/slice/tb_slice_xbar.sv
