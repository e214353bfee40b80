set clock_period 15.625

# the post-processor sits inside a chip, so each side of a port path gets 30% of the period
set io_max_delay [expr {0.3 * $clock_period}]

# The neighbouring registers hang on the same clock tree as the block's own,
# so every port delay is taken from the clock pin of one of the block's
# flip-flops, as in chv_top.sdc. The minimum delays add 0.2 ns of clock to
# output (inputs) or of hold (outputs) of the neighbour. Synthesis reads this
# file before there are flip-flops and times from the edge at the port, which
# its ideal clock makes the same time.
set io_min_delay 0.2
set reference {}
set flip_flops [get_cells -quiet -hierarchical -filter "ref_name =~ sg13g2_df*"]
if {[llength $flip_flops] > 0} {
  set reference [list -reference_pin [get_pins -of_objects [lindex $flip_flops 0] -filter "name == CLK"]]
}

create_clock -name clk -period $clock_period [get_ports clk]

# From the clock tree step on the clock is propagated and its skew is timed,
# so the hold uncertainty covers only the jitter and variation that the timer
# does not model, and is kept well below that of setup.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# rst_n is a synchronous reset and is timed like any other data input
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk {*}$reference -max $io_max_delay $data_inputs
set_input_delay -clock clk {*}$reference -min $io_min_delay $data_inputs
set_output_delay -clock clk {*}$reference -max $io_max_delay [all_outputs]
set_output_delay -clock clk {*}$reference -min [expr {-$io_min_delay}] [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
set_load 0.02 [all_outputs]

# rst_n is one unbuffered net to every register until placement repair
# buffers it, so layout leaves it untimed up to the clock tree step, where
# pre_cts.tcl drops the exception again
if {[info exists ::env(CHV_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]
}
