set clk_period 12.5
set io_max_delay 3.0
set input_min_delay 0.5
set output_min_delay -0.2

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# PORT DELAYS
# The column buses and the serializers are on the same die and clock, so about a
# quarter of the period is left to each side. The output minimum is negative
# to hold the data 0.2 ns after the edge at the receiving flop.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max $io_max_delay $data_inputs
set_input_delay -clock i_clk -min $input_min_delay $data_inputs
set_output_delay -clock i_clk -max $io_max_delay [all_outputs]
set_output_delay -clock i_clk -min $output_min_delay [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
