set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set data_inputs [all_inputs -no_clocks]

# skew, jitter and wire delay until layout measures them: 50 ps of skew and
# jitter plus 200 ps for the wires that synthesis does not see
set_clock_uncertainty -setup 250 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# neighbours use 40% of the cycle on each side of the boundary
set_input_delay -max 1000 -clock clk $data_inputs
set_output_delay -max 1000 -clock clk [all_outputs]

# earliest change is a bare neighbour flop at the fast corner, and the
# receiving flop needs up to 10 ps of hold after the edge
set_input_delay -min 30 -clock clk $data_inputs
set_output_delay -min -10 -clock clk [all_outputs]

# boundary drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
