# Port budgets of the unit layouts from the timing of the whole cluster, run
# by the router on the netlist of make synth (syn/synth.mk sets the inputs).

foreach name {BUDGET_NETLIST BUDGET_SDC BUDGET_UNIT_SDC BUDGET_DIR PLATFORM_DIR} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "port_budgets: $name is not set"
    exit 2
  }
}
set platform $::env(PLATFORM_DIR)
set out_dir $::env(BUDGET_DIR)
set started [clock seconds]

# Unit instances of the cluster, by layout top of syn/units
set unit_patterns {
  core_tlb  {^g_core\[[0-9]+\]\.u_core_tlb$}
  slice     {^g_slice\[[0-9]+\]\.u_slice$}
  xbar      {^u_slice_xbar$}
  walk      {^u_walk$}
  shootdown {^u_shootdown$}
}

# Slow corner for setup and recovery, fast corner for hold and removal
define_corners WC BC
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $platform/lef/fakeram7_64x256.lef
foreach corner {WC BC} speed {SS FF} {
  foreach lib [list \
    asap7sc7p5t_AO_RVT_${speed}_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_${speed}_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_${speed}_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_RVT_${speed}_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_RVT_${speed}_nldm_211120.lib.gz \
    fakeram7_64x256.lib] {
    read_liberty -corner $corner $platform/lib/NLDM/$lib
  }
}
read_verilog $::env(BUDGET_NETLIST)
link_design -hier gdt_cluster
read_sdc $::env(BUDGET_SDC)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set ::sta_recovery_removal_checks_enabled 1
set period [get_property [get_clocks clk] period]

proc timed {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

# Ports of the cluster answer to fewer properties than pins
proc property_or {object property fallback} {
  if {[catch {get_property $object $property} value]} { return $fallback }
  return $value
}

# The driver of a unit pin, as a name, and whether its net leaves the
# cluster
proc border_of {pin} {
  set drivers {}
  foreach candidate [get_fanin -to $pin -pin_levels 1] {
    if {[property_or $candidate is_hierarchical 0]} { continue }
    set direction [get_property $candidate direction]
    if {[property_or $candidate is_port 1] ? $direction eq "input" : $direction eq "output"} {
      lappend drivers $candidate
    }
  }
  if {[llength $drivers] != 1} { return {} }
  set driver [lindex $drivers 0]
  set to_port 0
  foreach load [get_fanout -from $pin -pin_levels 1] {
    if {[property_or $load is_port 1] && [get_property $load direction] eq "output"} {
      set to_port 1
    }
  }
  return [list [get_full_name $driver] [property_or $driver is_port 1] $to_port]
}

proc find_object {name is_port} {
  if {$is_port} { return [get_ports $name] }
  return [get_pins $name]
}

# Budget rule
# A border is given one time for late data and one for early data, which the
# unit on the driving side must meet at its output and the unit on the
# receiving side takes as the arrival at its input.
#
# Late data: the worst path through the border has the arrival a at the
# border and needs it by the required time r, so it takes a + (period - r)
# in all. Its slack, positive or negative, is shared in proportion to the
# delay on each side, so the border gets period * a / (a + period - r). The
# clock-to-output of the launching register counts with the first piece
# and the setup of the capturing register with the last, so a port next to
# a register also gets a share for its wire. Along a path this fraction
# a / (a + period - r) only grows, so where the flat timing
# meets the clock every piece between two borders keeps at least its own
# delay, and the pieces of every path add up to the period. Where the
# border is a port of the cluster, its budget from the cluster SDC stands.
#
# Early data: the border gets half of its earliest arrival, so every piece
# has to keep only half of its own shortest delay, and the receiving unit
# holds with inputs that change earlier than in the flat timing. The layout
# may remove a buffer that synthesis put on a wire through a unit, and the
# half left over covers that. Where the border is a port of the cluster,
# the cluster SDC stands here too.
#
# Both times are those of the net's driver, so the two units on a net see
# the same figures. The buffers that the step below adds to a wide net then
# fall to the receiving unit, whose layout builds them as its own.
proc budget_of {border period} {
  lassign $border driver_name from_port to_port
  set driver [find_object $driver_name $from_port]
  set late_arrival [get_property $driver arrival_max]
  set early_arrival [get_property $driver arrival_min]
  set late_required [get_property $driver required_max]
  set early_required [get_property $driver required_min]
  foreach value [list $late_arrival $early_arrival $late_required $early_required] {
    if {![timed $value]} { return [list "" "" "" "" "" ""] }
  }

  if {$from_port} {
    set late $late_arrival
    set early $early_arrival
  } elseif {$to_port} {
    set late $late_required
    set early $early_required
  } else {
    set late [expr {$period * $late_arrival / ($late_arrival + $period - $late_required)}]
    set early [expr {$early_arrival / 2.0}]
  }
  return [list $late $early $late_arrival $late_required $early_arrival $early_required]
}

# Unit instances and the borders of their ports, taken before the buffering
# below adds ports to the modules
set instances [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  dict for {unit pattern} $unit_patterns {
    if {[regexp $pattern $name]} { dict set instances $name $unit }
  }
}
dict for {unit pattern} $unit_patterns {
  if {[lsearch -exact [dict values $instances] $unit] < 0} {
    puts stderr "port_budgets: no instance of $unit in the cluster"
    exit 1
  }
}
set borders [dict create]
dict for {instance unit} $instances {
  foreach pin [get_pins -of_objects [get_cells $instance]] {
    set port [string range [get_full_name $pin] [string length $instance/] end]
    if {$port eq "clk_i"} { continue }
    dict set borders $instance $port [list [get_property $pin direction] [border_of $pin]]
  }
}
puts "port_budgets: borders found after [expr {[clock seconds] - $started}] s"

# Buffer trees
# Synthesis leaves the reset net and other wide nets with one driver each,
# which the layout later buffers. No cell is placed yet, so we buffer every
# net to a fanout of 16. The reset from the synchronizer then reaches the
# clear pins and the ready gates of every unit through a tree, as it will be
# built, and its arrival at each unit's rst_ni is timed like any other port.
set_max_fanout 16 [current_design]
repair_design
puts "port_budgets: netlist buffered after [expr {[clock seconds] - $started}] s"

# Budgets of every unit port, worst over the instances of its unit
set budgets [dict create]
dict for {instance ports} $borders {
  set unit [dict get $instances $instance]
  dict for {port found} $ports {
    lassign $found direction border
    if {![dict exists $budgets $unit $port]} {
      dict set budgets $unit $port [list $direction "" "" "" "" "" "" ""]
    }
    if {$border eq ""} { continue }
    lassign [dict get $budgets $unit $port] - late early arrival required early_arrival early_required worst
    lassign [budget_of $border $period] new_late new_early new_arrival new_required new_early_arrival new_early_required
    set later [expr {$direction eq "input"}]
    if {$new_late ne "" && ($late eq "" || ($later ? $new_late > $late : $new_late < $late))} {
      set late $new_late
      set arrival $new_arrival
      set required $new_required
      set worst $instance
    }
    if {$new_early ne "" && ($early eq "" || ($later ? $new_early < $early : $new_early > $early))} {
      set early $new_early
      set early_arrival $new_early_arrival
      set early_required $new_early_required
    }
    dict set budgets $unit $port \
      [list $direction $late $early $arrival $required $early_arrival $early_required $worst]
  }
}
puts "port_budgets: borders timed after [expr {[clock seconds] - $started}] s"

# A port that no timed path of the cluster crosses (a constant, or a signal
# that the other side does not read) still gets both delays, those that the
# cluster's constraints give a port of the cluster, so every unit port is
# constrained.
foreach name {port_share port_input_min port_output_min} {
  if {![info exists ::$name]} {
    puts stderr "port_budgets: $::env(BUDGET_SDC) sets no $name"
    exit 2
  }
}
proc fallback_of {direction period} {
  if {$direction eq "input"} {
    return [list [expr {$::port_share * $period}] [expr {double($::port_input_min)}]]
  }
  return [list [expr {(1.0 - $::port_share) * $period}] [expr {-double($::port_output_min)}]]
}

# Unit constraint files and tables
file mkdir $out_dir
set channel [open $::env(BUDGET_UNIT_SDC) r]
set common [read $channel]
close $channel
dict for {unit ports} $budgets {
  set sdc [open $out_dir/gdt_layout_$unit.sdc w]
  set table [open $out_dir/$unit.txt w]
  puts $sdc "# Constraints of the unit layout gdt_layout_$unit, written by\n# syn/port_budgets.tcl from syn/gdt_unit.sdc and the timing of the cluster\n# netlist. Generated on every make synth, never edited by hand.\n"
  puts -nonewline $sdc $common
  puts $sdc "\n# Port budgets"
  puts $table [format "%-40s %-6s %9s %9s %9s %9s %9s %9s  %s" \
    port dir late early arrival required earliest hold_req worst_instance]
  set untimed {}
  set short {}
  foreach port [lsort -dictionary [dict keys $ports]] {
    lassign [dict get $ports $port] direction late early arrival required early_arrival early_required worst
    set object "\[get_ports \{$port\}\]"
    if {$late eq ""} {
      lappend untimed $port
      lassign [fallback_of $direction $period] late early
    }
    if {$direction eq "input"} {
      puts $sdc [format "set_input_delay {*}\$port_clock -max %.1f %s" $late $object]
    } else {
      puts $sdc [format "set_output_delay {*}\$port_clock -max %.1f %s" [expr {$period - $late}] $object]
    }
    if {$arrival ne "" && ($late < $arrival || $late > $required)} {
      lappend short [format "%s %.1f outside %.1f to %.1f" $port $late $arrival $required]
    }
    if {$early eq ""} {
      set early [lindex [fallback_of $direction $period] 1]
    }
    if {$direction eq "input"} {
      puts $sdc [format "set_input_delay {*}\$port_clock -min %.1f %s" $early $object]
    } else {
      puts $sdc [format "set_output_delay {*}\$port_clock -min %.1f %s" [expr {-$early}] $object]
    }
    set cells {}
    foreach value [list $late $early $arrival $required $early_arrival $early_required] {
      lappend cells [expr {$value eq "" ? "-" : [format %.1f $value]}]
    }
    puts $table [format "%-40s %-6s %9s %9s %9s %9s %9s %9s  %s" $port $direction {*}$cells $worst]
  }
  close $sdc
  close $table

  # A budget outside its flat arrival and required time marks a path that
  # misses the clock in the flat timing, so some piece of it must be faster
  # than it is there.
  puts [format "port_budgets: %-10s %5d ports, %d without a timed path (cluster port budget)%s" $unit [dict size $ports] \
    [llength $untimed] [expr {[llength $untimed] ? ", such as [lrange $untimed 0 4]" : ""}]]
  foreach problem $short {
    puts "port_budgets: $unit budget $problem"
  }
}
puts "port_budgets: done after [expr {[clock seconds] - $started}] s"
