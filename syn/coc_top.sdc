# coc_top constraints, ASAP7 times in ps

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk_i]

# Port budgets
# We take every data port to meet a registered interface of the same clock.
# The far side keeps 30% of the period, and the minimum figures cover its
# fastest clock-to-output and its hold time. Loads are in fF.
set input_max [expr {0.3 * $clk_period}]
set input_min 60
set output_max [expr {0.3 * $clk_period}]
set output_min -20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# Reset assertion is asynchronous and its release is retimed by the two-flop
# synchronizer, so the reset port has no timed path into the design.
set_false_path -from [get_ports rst_ni]
