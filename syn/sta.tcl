set out $::env(SYNTH_OUT)

foreach lib [concat $::env(SYNTH_STDCELL_LIBS) $::env(SYNTH_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $::env(SYNTH_TOP)
read_sdc syn/bmx_top.sdc

report_checks -path_delay max -fields {slew cap fanout} -digits 1 > $out/worst_path.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format end > $out/failing_endpoints.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format summary > $out/failing_paths.txt
report_tns > $out/tns.txt
report_wns >> $out/tns.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.txt

# endpoints grouped by the top-level instance they sit in
set unit_pins [dict create]
foreach pin [all_registers -data_pins] {
  set unit [lindex [split [get_full_name $pin] "./"] 0]
  dict lappend unit_pins $unit $pin
}
dict lappend unit_pins ports {*}[all_outputs]

file delete $out/unit_paths.txt
set summary [open $out/units.txt w]
foreach unit [lsort [dict keys $unit_pins]] {
  set pins [dict get $unit_pins $unit]
  set failing 0
  set worst ""
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if {$slack eq "INF" || $slack eq ""} {
      continue
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      incr failing
    }
  }
  puts $summary [format "%-10s endpoints %7d  failing %7d  worst slack %s" \
    $unit [llength $pins] $failing $worst]
  report_checks -path_delay max -to $pins -fields {fanout} -digits 1 >> $out/unit_paths.txt
}
close $summary
