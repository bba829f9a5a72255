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

# Reset
# Where the synchronizer is part of the design (the whole block, or
# coc_rst_sync laid out alone), rst_ni may change at any time and reaches
# only the data pin of the first stage, which samples it as an asynchronous
# signal. That path alone is false. Every other unit laid out alone takes the
# synchronized reset as rst_ni, a signal of clk_i, so it keeps the input
# delays above and is checked for recovery and removal at the clears.
# A unit laid out alone gets its rst_ni from the synchronizer's last stage, a
# flop of this clock a short wire away, so its reset keeps only a tenth of the
# period for that flop and wire instead of the far side's 30%.
if {[llength [get_ports -quiet rst_no]] > 0 || [llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni] -to [all_registers -data_pins]
} else {
  set_input_delay -clock clk -max [expr {0.1 * $clk_period}] [get_ports rst_ni]
}
