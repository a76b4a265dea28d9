# Bethel-RS timing constraints

set clock_period 15.625
set input_delay_max 4.0
set input_delay_min 0.5
set output_delay_max 4.0
set output_delay_min 0.3

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 0.3 [get_clocks core_clock]
set_clock_uncertainty -hold 0.1 [get_clocks core_clock]

# Interface budget
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

# The Q-Channel request is asynchronous and enters through a two-flop synchronizer
if {[llength [get_ports -quiet i_qreqn]]} {
  set_false_path -from [get_ports i_qreqn]
}

# Test mode is tied off in functional operation
if {[llength [get_ports -quiet i_test_mode]]} {
  set_case_analysis 0 [get_ports i_test_mode]
}
