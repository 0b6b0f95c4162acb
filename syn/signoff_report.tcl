# Sign-off figures of the finished layout, one line each, for
# syn/pnr_report.py. A missing figure is written as a line of its own that
# the script refuses.
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $signoff "missing $check slack at $corner"
      continue
    }
    set worst [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < $worst} { set worst $slack }
    }
    puts $signoff [format "slack %s %s %.1f" $corner $check $worst]
  }
}

# Routed nets. A signal net with two or more pins must carry a wire.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} { puts $signoff "unrouted net [$net getName]" }
  }
}
puts $signoff "nets $nets unrouted $unrouted"

# The router's own check of opens and dead ends adds the line
# "wiring faults N" from the hook that make pnr names.
if {[info exists ::env(SIGNOFF_WIRING_TCL)] && $::env(SIGNOFF_WIRING_TCL) ne ""} {
  source $::env(SIGNOFF_WIRING_TCL)
}

# Design rules of the routed layout
set drc_file $::env(REPORTS_DIR)/6_drc.rpt
drt::check_drc -output_file $drc_file
set violations 0
set channel [open $drc_file r]
while {[gets $channel line] >= 0} {
  if {[string match -nocase "*violation type*" $line]} { incr violations }
}
close $channel
puts $signoff "drc violations $violations"

# Cells and area, leaving out fillers, decaps and taps
set dbu [$block getDefUnits]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} { continue }
  if {[string match DECAP* [$master getName]] || [string match FILLER* [$master getName]]} {
    continue
  }
  if {[$master isBlock]} { incr macros }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $signoff [format "cells %d macros %d area %.1f" $cells $macros $area]
close $signoff
