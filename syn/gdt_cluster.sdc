# Cluster constraints. Times are in ps and loads in fF, the units of the
# ASAP7 libraries.

set clock_period 1876
create_clock -name clk -period $clock_period [get_ports -quiet clk_i]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports -quiet rst_ni]]

# Port budgets
# Every neighbour launches and captures on this clock. We give each side a
# fifth of the period, so a combinational path from an input to an output
# (such as a ready that depends on the request) still has 60% of it. The
# minimum delays stand for 30 ps of clock-to-output in the neighbour and a
# 20 ps hold time at its flops. syn/port_budgets.tcl gives these figures to
# unit ports that no timed path of the cluster crosses.
set port_share      0.20
set port_input_min  30
set port_output_min -20
set_input_delay  -clock clk -max [expr {$port_share * $clock_period}] $data_inputs
set_input_delay  -clock clk -min $port_input_min $data_inputs
set_output_delay -clock clk -max [expr {$port_share * $clock_period}] [all_outputs]
set_output_delay -clock clk -min $port_output_min [all_outputs]

# The reset is asserted asynchronously and released through the reset
# synchronizer, so no path from its port is timed.
set_input_delay  -clock clk -max [expr {$port_share * $clock_period}] [get_ports -quiet rst_ni]
set_input_delay  -clock clk -min $port_input_min [get_ports -quiet rst_ni]
set_false_path -from [get_ports -quiet rst_ni]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
