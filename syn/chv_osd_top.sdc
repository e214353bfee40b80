set clock_period 15.625

# the post-processor sits inside a chip, so each side of a port path gets 30% of the period
set io_max_delay [expr {0.3 * $clock_period}]
set io_min_delay 0.2

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# rst_n is a synchronous reset and is timed like any other data input
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
set_load 0.02 [all_outputs]

# rst_n is one unbuffered net to every register until placement repair
# buffers it, so layout leaves it untimed up to the clock tree step, where
# reset_timing.tcl drops the exception again
if {[info exists ::env(CHV_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]
}
