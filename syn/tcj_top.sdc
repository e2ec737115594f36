# Tisdale-CJT timing constraints

# Clock at twice the crossing rate
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# Port groups
set reset_ports [get_ports -quiet rst_n]
set data_inputs [all_inputs -no_clocks]
if {[llength $reset_ports] > 0} {
  set data_inputs [delete_from_list $data_inputs $reset_ports]
}

# The neighbouring chips launch and capture on the same clock through the
# board. Their clock-to-output time and the trace take up to 40% of the period
# (5.0 ns) on the way in, and the receiver's setup time and the trace take the
# same on the way out. The earliest input change is 1.0 ns after the edge (the
# fastest launch register plus the shortest trace). A receiver needs its data
# held for 0.3 ns after the edge, which the minimum output delay of -0.3 ns
# demands of every output.
set input_max 5.0
set input_min 1.0
set output_max 5.0
set output_min -0.3

# Drive and load at the ports
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# Input and output delays
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The synchronous reset reaches every flop through its data logic, so it gets
# the same input delays as the data ports. Its net is buffered only during
# placement, so it has no driving cell, which before placement would charge
# the whole unbuffered fanout to one port buffer.
if {[llength $reset_ports] > 0} {
  set_input_delay -max $input_max -clock clk $reset_ports
  set_input_delay -min $input_min -clock clk $reset_ports
}
