-f rtl/gdt_cluster.f
syn/units/gdt_layout_core_tlb.sv
syn/units/gdt_layout_slice.sv
syn/units/gdt_layout_xbar.sv
syn/units/gdt_layout_walk.sv
syn/units/gdt_layout_shootdown.sv
