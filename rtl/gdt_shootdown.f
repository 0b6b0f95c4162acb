+incdir+rtl/shootdown
rtl/shootdown/gdt_inv_switch.sv
rtl/shootdown/gdt_inv_tree.sv
rtl/shootdown/gdt_shootdown_engine.sv
rtl/shootdown/gdt_fabric_port_rx.sv
rtl/shootdown/gdt_fabric_port_tx.sv
rtl/shootdown/gdt_fabric_port_table.sv
rtl/shootdown/gdt_fabric_port.sv
rtl/shootdown/gdt_apb_regs.sv
rtl/shootdown/gdt_shootdown_unit.sv
