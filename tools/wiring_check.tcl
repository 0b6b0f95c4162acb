# laypnr's check of the routed wiring by metal alone (opens, dead ends),
# sourced by syn/signoff_report.tcl with its report open as $signoff
puts $signoff "wiring faults [check_wiring]"
