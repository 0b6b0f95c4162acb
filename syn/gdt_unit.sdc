# Constraints common to the unit layouts. Times are in ps and loads in fF.
# The port budgets that follow this text in each unit's file are taken from
# the timing of the whole cluster (syn/port_budgets.tcl).

set clock_period 1876
create_clock -name clk -period $clock_period [get_ports -quiet clk_i]

# Port budgets count from the clock edge at the registers, as in the
# cluster's own timing, where every register sees the same ideal clock. They
# refer to the clock's arrival at one register of the unit, so they follow
# the unit's clock tree at each corner, which a virtual clock with one
# latency for both corners cannot. The crossbar has no register and refers
# to a virtual clock.
set port_registers [all_registers -clock_pins]
if {[llength $port_registers] > 0} {
  set port_clock [list -clock clk -reference_pin [lindex $port_registers 0]]
} else {
  create_clock -name clk_ports -period $clock_period
  set port_clock [list -clock clk_ports]
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Reset
# The cluster has one reset synchronizer, in the shootdown unit, and every
# other unit takes its output on rst_ni as a timed signal. Only the raw
# rst_ni of the shootdown unit is left untimed, because it is asserted
# asynchronously and reaches nothing but the synchronizer's clear pins.
if {[llength [get_ports -quiet rst_no]] > 0} {
  set_false_path -from [get_ports rst_ni]
}
