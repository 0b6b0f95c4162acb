+incdir+dv/formal
-f rtl/gdt_common.f
rtl/core/gdt_miss_oldest.sv
rtl/core/gdt_miss_refill.sv
rtl/core/gdt_miss_answer.sv
dv/formal/gdt_miss_answer_fv.sv
