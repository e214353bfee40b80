set clock_period 15.625
set io_max_delay [expr {0.3 * $clock_period}]
set io_min_delay 0.2

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
set_load 0.02 [all_outputs]
