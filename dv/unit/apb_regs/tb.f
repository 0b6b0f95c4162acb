-f rtl/gdt_common.f
-f rtl/gdt_shootdown.f
dv/unit/apb_regs/tb_apb_regs.sv
