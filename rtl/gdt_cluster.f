-f rtl/gdt_common.f
-f rtl/gdt_core.f
-f rtl/gdt_slice.f
-f rtl/gdt_walk.f
-f rtl/gdt_shootdown.f
rtl/top/gdt_cluster.sv
rtl/top/gdt_cluster_formal.sv
