+incdir+rtl/pkg
rtl/pkg/gdt_pkg.sv
rtl/pkg/gdt_xlate_pkg.sv
rtl/common/gdt_fifo.sv
rtl/common/gdt_rr_arb.sv
rtl/common/gdt_onehot_index.sv
rtl/common/gdt_rst_sync.sv
rtl/common/gdt_rst_port.sv
