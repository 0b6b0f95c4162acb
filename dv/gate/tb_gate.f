+incdir+rtl/pkg
rtl/pkg/gdt_pkg.sv
rtl/pkg/gdt_xlate_pkg.sv
+incdir+dv/top
dv/top/gdt_tb_if.sv
dv/top/gdt_tb_pkg.sv
dv/top/tb_cluster.sv
dv/gate/tb_gate_reset.sv
dv/gate/fakeram7_64x256.sv
+define+GDT_GATE_LEVEL
