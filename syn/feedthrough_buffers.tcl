# A net that joins an input port straight to an output port holds no cell
# that hold repair could size or pad, and the port budgets still ask it for
# a least delay. Each such net gets a buffer after the resize step, which
# takes out the buffers of synthesis, so that the repairs have a cell to work
# on. The budgets leave room for it, because the flat netlist that set them
# has a buffer there too.
set bare {}
foreach net [[ord::get_db_block] getNets] {
  if {[llength [$net getITerms]] > 0} { continue }
  set inputs 0
  set outputs 0
  foreach bterm [$net getBTerms] {
    switch [$bterm getIoType] {
      INPUT { incr inputs }
      OUTPUT { incr outputs }
    }
  }
  if {$inputs == 1 && $outputs > 0} { lappend bare [$net getName] }
}

foreach name $bare {
  insert_buffer -net [get_nets [string map {[ \\[ ] \\]} $name]] \
    -buffer_cell BUFx2_ASAP7_75t_R -buffer_name feedthrough -net_name feedthrough
}
puts "feedthrough_buffers: [llength $bare] nets from an input port to an output port buffered"
