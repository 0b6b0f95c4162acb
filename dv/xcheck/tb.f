-f rtl/gdt_cluster.f
dv/xcheck/tb_xcheck.sv
