# Core clock and port budgets

set clk_period 2604
set port_budget [expr {0.2 * $clk_period}]

# An input is launched by a flop of a neighbouring block on the same clock
# tree, so it arrives no sooner than that tree's insertion delay plus a
# clock-to-output. A twentieth of the cycle stands for both, because a zero
# minimum would fix the other block's clock tree with hold buffers here.
set input_min [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk_i]

# Give each port a fifth of the cycle outside the block
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $port_budget $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $port_budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Report each kind of path on its own
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from $data_inputs -to [all_outputs]
