source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(BMX_STAGE)] ? $::env(BMX_STAGE) : "3_place"}]
load_design $stage.odb $stage.sdc
estimate_parasitics -placement

proc worst_slack_at { scene path_delay } {
  set path_ends [find_timing_paths -path_delay $path_delay -scenes $scene -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    error "no constrained path at $scene"
  }
  return [get_property [lindex $path_ends 0] slack]
}

set report [open $::env(REPORTS_DIR)/bmx_place_timing.txt w]
puts $report "unit $::env(DESIGN_NAME) stage $stage"
puts $report "instances [sta::network_leaf_instance_count]"
puts $report [format "wc_setup_wns_ps %.0f" [worst_slack_at WC max]]
puts $report [format "wc_setup_tns_ps %.0f" [sta::total_negative_slack -scene WC -max]]
puts $report [format "bc_hold_wns_ps %.0f" [worst_slack_at BC min]]

# worst setup slack by path class, because a path from an input port to an
# output port has no time left under the port budget
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set starts [all_registers -clock_pins]
set ends [all_registers -data_pins]
foreach {class from to} [list in_to_out $inputs $outputs in_to_reg $inputs $ends \
  reg_to_reg $starts $ends reg_to_out $starts $outputs] {
  set path_ends [find_timing_paths -path_delay max -scenes WC -from $from -to $to \
    -group_path_count 1]
  if { [llength $path_ends] == 0 } {
    puts $report "wc_wns_$class none"
  } else {
    puts $report [format "wc_wns_%s %.0f" $class [get_property [lindex $path_ends 0] slack]]
  }
}

# five worst paths at the slow corner, one per endpoint bus, with the cells
# on each path
set path_ends [find_timing_paths -path_delay max -scenes WC -group_path_count 1000 \
  -endpoint_path_count 1 -sort_by_slack]
set failing 0
foreach path_end $path_ends {
  if { [get_property $path_end slack] < 0 } {
    incr failing
  }
}
puts $report "wc_failing_endpoints $failing (of the worst [llength $path_ends])"
set buses {}
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  regsub -all {\\?\[[0-9]+\\?\]} $end {} bus
  regsub {\$.*} $bus {} bus
  if { [lsearch -exact $buses $bus] >= 0 } {
    continue
  }
  lappend buses $bus
  if { [llength $buses] > 5 } {
    break
  }
  set cells {}
  set modules {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" && ![$pin is_top_level_port] } {
      set inst [$pin instance]
      lappend cells [get_property $inst ref_name]
      set module [file dirname [get_full_name $inst]]
      if { [lsearch -exact $modules $module] < 0 } {
        lappend modules $module
      }
    }
  }
  puts $report [format "path %s -> %s slack %.0f cells %d in %s: %s" $start $end \
    [get_property $path_end slack] [llength $cells] [join $modules ,] [join $cells { }]]
}

# hold at the fast corner with the ideal clock, counted per endpoint, and the
# five worst endpoints
set hold_ends [find_timing_paths -path_delay min -scenes BC -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max -0.01]
puts $report "bc_hold_failing_endpoints [llength $hold_ends]"
foreach path_end [lrange $hold_ends 0 4] {
  puts $report [format "hold %s -> %s slack %.0f" \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]] [get_property $path_end slack]]
}
close $report

report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/bmx_place_paths.txt
