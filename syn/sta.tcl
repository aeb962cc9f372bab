set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set repeated $::env(SYNTH_REPEATED)

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SYNTH_NETLISTS) {
  read_verilog $netlist
}
link_design $top

# leaf cells and macros below an instance, counted once per module because a
# list of all 2.6 million leaf cells costs gigabytes
proc leaf_count { instance } {
  global module_cells module_macros module_uses
  set module [get_property $instance ref_name]
  incr module_uses($module)
  if { [info exists module_cells($module)] } {
    return [list $module_cells($module) $module_macros($module)]
  }
  set cells 0
  set macros 0
  set children [$instance child_iterator]
  while { [$children has_next] } {
    set child [$children next]
    if { [get_property $child is_hierarchical] } {
      lassign [leaf_count $child] child_cells child_macros
      incr cells $child_cells
      incr macros $child_macros
    } else {
      incr cells
      if { [string match fake* [get_property $child ref_name]] } {
        incr macros
      }
    }
  }
  $children finish
  set module_cells($module) $cells
  set module_macros($module) $macros
  return [list $cells $macros]
}

set lines {}
set total_cells 0
set total_macros 0
set children [[sta::top_instance] child_iterator]
while { [$children has_next] } {
  set child [$children next]
  if { [get_property $child is_hierarchical] } {
    lassign [leaf_count $child] cells macros
    lappend lines [format "%-18s %9d cells %4d macros" [get_full_name $child] $cells $macros]
  } else {
    set cells 1
    set macros [string match fake* [get_property $child ref_name]]
  }
  incr total_cells $cells
  incr total_macros $macros
}
$children finish
set report [open $out/cells.txt w]
puts $report [format "%-18s %9d cells %4d macros" total $total_cells $total_macros]
puts $report [join [lsort $lines] "\n"]
foreach unit $repeated {
  if { ![info exists module_uses($unit)] } {
    error "no instance of $unit in $top"
  }
  puts $report [format "%-18s %9d cells %4d macros each, %d instances" $unit \
    $module_cells($unit) $module_macros($unit) $module_uses($unit)]
}
close $report

read_sdc syn/bmx.sdc

# the reset tree is built at placement, so before it only data paths are timed
set_false_path -from [get_ports rst_n]

# the data pins of registers and macros by top-level unit, and those of the
# top's own cells under the top's name
set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  set path [split [get_full_name $pin] /]
  set unit [expr {[llength $path] > 2 ? [lindex $path 0] : $top}]
  dict lappend endpoints $unit $pin
}
set units {}
foreach cell [get_cells -filter "is_hierarchical == 1" *] {
  lappend units [get_full_name $cell]
}
if { [dict exists $endpoints $top] } {
  lappend units $top
}
foreach unit [dict keys $endpoints] {
  if { $unit ni $units } {
    error "endpoints of $unit in no unit"
  }
}

# worst setup slack, total negative slack and failing endpoints in each unit,
# then at the top's output ports, with the endpoints that no clocked path
# reaches counted apart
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
  set unconstrained 0
  foreach pin $pins {
    set slack [get_property $pin slack_max]
    if { ![string is double -strict $slack] || $slack > 1e20 } {
      incr unconstrained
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
  puts $report [format \
    "%-10s endpoints %7d worst slack %6.0f ps tns %10.0f ps failing %7d unconstrained %d" \
    $unit [llength $pins] $worst $total $failing $unconstrained]
  report_checks -path_delay max -to $pins -fields {fanout} -digits 1 >> $out/unit_paths.txt
  if { $design_worst eq "" || $worst < $design_worst } {
    set design_worst $worst
  }
  set design_total [expr {$design_total + $total}]
}
close $report

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format summary \
  > $out/worst_paths.txt

set report [open $out/tns.txt w]
puts $report [format "worst %.0f ps" $design_worst]
puts $report [format "tns %.0f ps" $design_total]
close $report
