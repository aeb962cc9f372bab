set clock_period 2222

# each unit gets half the period on either side of a port, so a port path
# between two units that each meet these delays fits one period
set port_delay_max [expr {0.5 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# ports are timed against the clock at one of the unit's own flops, which
# stands for the neighbouring unit's flops on the same balanced tree. Timed
# against the ideal edge, every input path of a unit with a deep tree must be
# delayed by the whole tree: the eight row units needed more hold buffers
# than the flow inserts, and their outputs lost the tree to setup.
set flop_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if { [string match */CLK $name] } {
    lappend flop_clock_pins $name
  }
}
set neighbour_pin [get_pins [lindex [lsort $flop_clock_pins] 0]]

# the minimum delays of 0 ps let a port path hold as a flop-to-flop path
# does, by the launching flop's clock-to-output against the capture flop's
# hold time
set inputs [all_inputs -no_clocks]
set_input_delay -max $port_delay_max -clock clk -reference_pin $neighbour_pin $inputs
set_input_delay -min 0 -clock clk -reference_pin $neighbour_pin $inputs
set_output_delay -max $port_delay_max -clock clk -reference_pin $neighbour_pin [all_outputs]
set_output_delay -min 0 -clock clk -reference_pin $neighbour_pin [all_outputs]

# rst_n comes straight from the SoC's reset synchronizer flop, so only its
# clock-to-Q and wire arrive before the edge; it gates the port valids and
# readies within the cycle, as the reset rule of the interface needs
set reset_delay_max [expr {0.1 * $clock_period}]
set_input_delay -max $reset_delay_max -clock clk -reference_pin $neighbour_pin [get_ports rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
