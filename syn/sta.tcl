set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYNTH_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc syn/bmx.sdc

# leaf cells and macros under each top-level instance
set counts [dict create]
set macros [dict create]
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
foreach cell $leaf_cells {
  set unit [lindex [split [get_full_name $cell] /] 0]
  dict incr counts $unit
  if { [string match fake* [get_property $cell ref_name]] } {
    dict incr macros $unit
  }
}
set report [open $out/cells.txt w]
puts $report [format "%-10s %9d cells %4d macros" total [llength $leaf_cells] \
  [tcl::mathop::+ 0 {*}[dict values $macros]]]
set units {}
foreach cell [get_cells -filter "is_hierarchical == 1" *] {
  set unit [get_full_name $cell]
  lappend units $unit
  set count [expr {[dict exists $counts $unit] ? [dict get $counts $unit] : 0}]
  set macro_count [expr {[dict exists $macros $unit] ? [dict get $macros $unit] : 0}]
  puts $report [format "%-10s %9d cells %4d macros" $unit $count $macro_count]
}
close $report

# worst setup slack of the endpoints inside each unit
set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend endpoints [lindex [split [get_full_name $pin] /] 0] $pin
}
set report [open $out/units.txt w]
file delete $out/unit_paths.txt
foreach unit $units {
  if { ![dict exists $endpoints $unit] } {
    puts $report [format "%-10s no register endpoints" $unit]
    continue
  }
  set pins [dict get $endpoints $unit]
  set path_ends [find_timing_paths -path_delay max -to $pins -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    error "no constrained path into $unit"
  }
  puts $report [format "%-10s endpoints %7d worst slack %6.0f ps" $unit [llength $pins] \
    [get_property [lindex $path_ends 0] slack]]
  report_checks -path_delay max -to $pins -fields {fanout} -digits 1 >> $out/unit_paths.txt
}
close $report
report_tns > $out/tns.txt
report_wns >> $out/tns.txt
