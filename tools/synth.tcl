# Synthesis of one top at the ASAP7 slow corner, with reports for tools/synth_report.py.
# gatesyn tools/synth.tcl OUT_DIR TOP FILE_LIST SDC PLATFORM_DIR THREADS [KEEP_MODULES [STAGES_DIR]]
# STAGES_DIR receives the inner stages that guide eqcheck.

if {[llength $argv] < 6} {
  puts stderr "usage: gatesyn tools/synth.tcl OUT_DIR TOP FILE_LIST SDC PLATFORM_DIR THREADS \[KEEP_MODULES \[STAGES_DIR\]\]"
  exit 2
}
lassign $argv out_dir top file_list sdc platform_dir threads keep_modules stages_dir

# File lists: one word a line, -f nesting, +incdir+ and comments
proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-f" || $word eq "-F"} {
        incr i
        read_file_list [lindex $words $i] sources includes
      } elseif {[string match +incdir+* $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} { lappend includes $dir }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        puts stderr "synth.tcl: option $word in $path is not understood"
        exit 2
      } else {
        lappend sources $word
      }
    }
  }
}

# Slow corner, RVT only, and the platform's own list of cells to avoid
set lib_dir $platform_dir/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

# The macro library is read last because it is in ns and the first library
# sets the units.
lappend libs $lib_dir/fakeram7_64x256.lib

set lefs [list \
  $platform_dir/lef/asap7_tech_1x_201209.lef \
  $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $platform_dir/lef/fakeram7_64x256.lef]

set_thread_count $threads

# The L1s, shadow buffers and walk caches are flop arrays by design, and the
# largest (the 64-entry DTLB) holds 8,000 bits. RAMs reach the macros only
# through the RAM wrapper, so a larger array here is a mistake.
set_memory_limit 8192
read_liberty $libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_lef $lefs

set sources {}
set includes {}
read_file_list $file_list sources includes
set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
read_rtl {*}$rtl_options $sources

set_reset_inputs rst_ni

# Registers keep their polarity so the netlist can be proved against the RTL.
set_design_rules -same_polarity

# Units keep their borders only so that cells can be counted by unit. Each
# place is still built with the times of the whole design.
if {[llength $keep_modules] > 0} {
  set_keep_hierarchy -in_place $keep_modules
}

read_sdc $sdc
if {$stages_dir ne ""} {
  file delete -force $stages_dir
  synthesize -effort medium -stages $stages_dir
} else {
  synthesize -effort medium
}

file mkdir $out_dir
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt

# Every endpoint, one line each, so each unit shows its own worst path
report_checks -path_count 1000000 -format end -digits 1 > $out_dir/endpoints.txt
report_checks -path_count 50 -digits 1 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
write_netlist $out_dir/$top.v
