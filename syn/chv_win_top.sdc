set clock_period 15.625

# the manager sits inside a chip beside the decoder, so each side of a port path gets 30% of the period
set io_max_delay [expr {0.3 * $clock_period}]

# The readout, the decoder and the host registers around the manager hang on
# the same clock tree as its own flip-flops, so their clock arrives as late as
# at the manager's. Every port delay is therefore taken from the clock pin of
# one of the manager's flip-flops. Synthesis reads this file before there are
# flip-flops, and under its ideal clock the edge at the port is the same time.
# The minimum delays add 0.2 ns of clock to output (inputs) or of hold
# (outputs) of the neighbour.
set io_min_delay 0.2
set reference {}
set flip_flops [get_cells -quiet -hierarchical -filter "ref_name =~ sg13g2_df*"]
if {[llength $flip_flops] > 0} {
  set reference [list -reference_pin [get_pins -of_objects [lindex $flip_flops 0] -filter "name == CLK"]]
}

create_clock -name clk -period $clock_period [get_ports clk]

# 0.25 ns covers jitter and the skew left after the clock tree, as in the decoder
set_clock_uncertainty 0.25 [get_clocks clk]

# rst_n is a synchronous reset and is timed like any other data input
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk {*}$reference -max $io_max_delay $data_inputs
set_input_delay -clock clk {*}$reference -min $io_min_delay $data_inputs
set_output_delay -clock clk {*}$reference -max $io_max_delay [all_outputs]
set_output_delay -clock clk {*}$reference -min [expr {-$io_min_delay}] [all_outputs]

# a small buffer drives each input and each output sees a short local net
set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
set_load 0.02 [all_outputs]

# rst_n reaches every register on one unbuffered net until placement repair
# buffers it, so layout leaves it untimed up to the clock tree step
if {[info exists ::env(CHV_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]
}
