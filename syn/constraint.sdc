# =============================================================================
# constraint.sdc : 80 MHz clock and port delays
# =============================================================================

set clock_period 12.5
set input_max    3.0
set input_min    0.5
set output_max   3.0
set output_min   0.5

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock core_clock -max $input_max  $data_inputs
set_input_delay  -clock core_clock -min $input_min  $data_inputs
set_output_delay -clock core_clock -max $output_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 $data_inputs
