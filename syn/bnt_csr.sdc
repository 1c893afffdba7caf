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

# apb, reset, ring state, completions and queue errors from the queue, operation counts
# from the address generator, and axi stalls at the ports
set_input_delay -max $input_max -clock i_clk $data_inputs
set_input_delay -min $input_min -clock i_clk $data_inputs

# apb, interrupt, and enable, abort and ring registers to the queue
set_output_delay -max $output_max -clock i_clk [all_outputs]
set_output_delay -min $output_min -clock i_clk [all_outputs]
