+incdir+dv/formal
-f rtl/gdt_common.f
-f rtl/gdt_shootdown.f
dv/formal/gdt_inv_switch_fv.sv
