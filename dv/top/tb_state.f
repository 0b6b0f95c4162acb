+define+GDT_TB_STATE
-f dv/top/tb.f
dv/top/tb_cluster_state.sv
