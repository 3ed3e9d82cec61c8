# Timing of one BIST-domain unit synthesized alone, a quarter of the period on every port

create_clock -name clk -period 12.5 [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]
set_input_delay 3.125 -clock clk [all_inputs -no_clocks]
set_output_delay 3.125 -clock clk [all_outputs]
