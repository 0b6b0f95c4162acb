-f rtl/gdt_cluster.f
+incdir+dv/top
dv/top/gdt_tb_if.sv
dv/top/gdt_tb_pkg.sv
dv/top/tb_cluster_formal.sv
