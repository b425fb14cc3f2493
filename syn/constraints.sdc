# CLOCK
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

# PORT GROUPS
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs

# INPUT DELAYS
# Every input gets the same budget because the MAC, the host interconnect and the reset
# controller all launch from flops on clk.
# The launching flops sit on the same clock tree as the unit's own flops, so the minimum
# delay holds their insertion delay (100 ps) as well as their clock-to-output time (50 ps).
# Without it the propagated clock of the capturing flop alone breaks hold on every input.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 150 -clock clk $data_inputs

# OUTPUT DELAYS
# The negative minimum is the hold time of the receiving flop.
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $data_outputs
set_output_delay -min -50 -clock clk $data_outputs
