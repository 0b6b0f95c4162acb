-f rtl/gdt_common.f
-f rtl/gdt_walk.f
dv/unit/axi/tb_axi_master.sv
