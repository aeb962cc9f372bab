set clock_period 2222

# each unit gets half the period on either side of a port, so a port path
# between two units that each meet these delays fits one period
set port_delay_max [expr {0.5 * $clock_period}]

# hold is split at 150 ps, about where a unit's registers see the clock edge,
# so a port path between two units that each meet the split also holds; a
# split at 0 ps left the whole clock tree of the receiving unit to its input
# paths, more hold buffering than the flow inserts
set clock_insertion 150

create_clock -name clk -period $clock_period [get_ports clk]

set inputs [all_inputs -no_clocks]
set_input_delay -max $port_delay_max -clock clk $inputs
set_input_delay -min $clock_insertion -clock clk $inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min [expr {-$clock_insertion}] -clock clk [all_outputs]

# rst_n comes straight from the SoC's reset synchronizer flop, so only its
# clock-to-Q and wire arrive before the edge; it gates the port valids and
# readies within the cycle, as the reset rule of the interface needs
set reset_delay_max [expr {0.1 * $clock_period}]
set_input_delay -max $reset_delay_max -clock clk [get_ports rst_n]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]
