set clock_period 3125
set input_max 940
set input_min 60
set output_max 940
set output_min 20

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Hold keeps 20 ps of the 60 ps setup margin, because jitter does not move a same-edge hold
# check and skew is timed on the propagated tree after clock tree synthesis.
set_clock_uncertainty -setup 60 [get_clocks i_clk]
set_clock_uncertainty -hold 20 [get_clocks i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# compute requests from the sequencer, scratchpad read data, factors and factor ready from
# the twiddle unit, and lane results
set_input_delay -max $input_max -clock i_clk $data_inputs
set_input_delay -min $input_min -clock i_clk $data_inputs

# compute handshakes to the sequencer, scratchpad reads and writes, twiddle reads, lane
# operands, and operation counts to the csr
set_output_delay -max $output_max -clock i_clk [all_outputs]
set_output_delay -min $output_min -clock i_clk [all_outputs]
