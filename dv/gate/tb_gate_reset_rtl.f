-f rtl/gdt_cluster.f
dv/gate/tb_gate_reset.sv
