# Hook of the layout flow after the netlist is read: the virtual clock of
# the port budgets follows the unit's clock tree from here on (kept in the
# database). The crossbar has no registers and so no tree to follow.
if {[llength [all_registers]] > 0} {
  align_virtual_clocks -follow
}
