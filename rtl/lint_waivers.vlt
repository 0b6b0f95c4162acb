`verilator_config

// Package constants are shared by every unit, and a build uses only some of
// them (the formal build never reads ReleaseCfg, for instance).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gdt_pkg.sv"

// Package helpers take whole structs and read only the fields they need.
// The leaf numbering helpers all take the configuration, even leaf_core,
// which does not depend on it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gdt_pkg.sv" -match "*unction variable*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gdt_xlate_pkg.sv" -match "*unction variable*"

// Assertions use the reset in disable iff, which Verilator counts as a
// synchronous use beside the asynchronous reset of the flops. The reset net
// can show under another name where a unit drives a port from it (such as
// axi_b_ready_o), and the reset synchronizer shifts the released reset
// through its flops as data by design. No other flop samples a reset.
lint_off -rule SYNCASYNCNET -file "*rtl/*"
