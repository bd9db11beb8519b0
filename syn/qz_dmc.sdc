# Quezon-DMC timing constraints
#
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries. The same file constrains the top and every unit that is
# synthesized alone, so it names ports only through all_inputs and all_outputs.

set clock_port i_clk
set clock_period 3125.0

# Port budgets. Inputs come from registers of the neighbouring block, and
# the minimum output delay is the hold time of the register that receives it.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 20.0
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20.0

# Clock
create_clock -name i_clk -period $clock_period [get_ports $clock_port]

# Leave room for jitter and for what layout adds to the tree
set_clock_uncertainty -setup 60.0 [get_clocks i_clk]
set_clock_uncertainty -hold 10.0 [get_clocks i_clk]

# Inputs
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -max $input_delay_max -clock i_clk $data_inputs
set_input_delay -min $input_delay_min -clock i_clk $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
set_output_delay -min $output_delay_min -clock i_clk [all_outputs]
set_load 4.0 [all_outputs]
