# Unit timing at the slow corner, before placement: 12.5 ns clock, 3 ns port budget.
read_liberty $::env(LIB)
read_liberty $::env(SRAMLIB)
read_verilog $::env(NET)
link_design $::env(UNIT)
create_clock -name i_clk -period 12.5 [get_ports i_clk]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max 3.0 $data_inputs
set_input_delay -clock i_clk -min 0.5 $data_inputs
set_output_delay -clock i_clk -max 3.0 [all_outputs]
set_output_delay -clock i_clk -min -0.2 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
# the reset is one unbuffered net before placement
set_false_path -from [get_ports i_rst_n]
report_worst_slack -max -digits 3
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -digits 3
