set clock_period 2220
set io_delay [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# the reset tree is built only at placement, so before that its unbuffered
# fan-out to every control register is left out of the timing
set_false_path -from [get_ports rst_n]
