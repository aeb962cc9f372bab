set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set repeated $::env(SYNTH_REPEATED)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach unit $repeated {
  read_liberty $out/$unit.lib
}
read_verilog $::env(SYNTH_NETLIST)
link_design $top
read_sdc syn/bmx.sdc

# the reset tree is built at placement, so before it only data paths are timed
set_false_path -from [get_ports rst_n]

# instances of each model
set instances [dict create]
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  set ref [get_property $cell ref_name]
  if { $ref in $repeated } {
    dict incr instances $ref
  }
}
foreach unit $repeated {
  if { ![dict exists $instances $unit] } {
    error "no instance of $unit in $top"
  }
}

# the data pins of registers and the inputs of the models with a setup check
set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend endpoints [lindex [split [get_full_name $pin] /] 0] $pin
}
set units {}
foreach cell [get_cells -filter "is_hierarchical == 1" *] {
  lappend units [get_full_name $cell]
}

# worst setup slack, total negative slack and failing endpoints in each unit,
# then at the top's output ports
dict set endpoints outputs [all_outputs]
lappend units outputs
set report [open $out/units.txt w]
file delete $out/unit_paths.txt
set design_worst ""
set design_total 0.0
foreach unit $units {
  if { ![dict exists $endpoints $unit] } {
    error "no register endpoint in $unit"
  }
  set pins [dict get $endpoints $unit]
  set worst ""
  set total 0.0
  set failing 0
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if { ![string is double -strict $slack] || $slack > 1e20 } {
      continue
    }
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
    if { $slack < 0 } {
      set total [expr {$total + $slack}]
      incr failing
    }
  }
  if { $worst eq "" } {
    error "no constrained endpoint in $unit"
  }
  puts $report [format "%-10s endpoints %7d worst slack %6.0f ps tns %10.0f ps failing %7d" \
    $unit [llength $pins] $worst $total $failing]
  report_checks -path_delay max -to $pins -fields {fanout} -digits 1 >> $out/unit_paths.txt
  if { $design_worst eq "" || $worst < $design_worst } {
    set design_worst $worst
  }
  set design_total [expr {$design_total + $total}]
}

# register to register paths inside the repeated units, once per instance
foreach unit $repeated {
  set file [open $out/$unit.slack.txt]
  lassign [gets $file] name worst total failing
  close $file
  if { $name ne $unit || ![string is integer -strict $failing] } {
    error "unparsed $out/$unit.slack.txt"
  }
  set count [dict get $instances $unit]
  puts $report [format "%-18s internal worst slack %6.0f ps tns %10.0f ps failing %7d, %d instances" \
    $unit $worst [expr {$total * $count}] [expr {$failing * $count}] $count]
  if { $worst < $design_worst } {
    set design_worst $worst
  }
  set design_total [expr {$design_total + $total * $count}]
}
close $report

set report [open $out/tns.txt w]
puts $report [format "worst %.0f ps" $design_worst]
puts $report [format "tns %.0f ps" $design_total]
close $report
