# Core clock and port budgets

set clock_period 2604
set port_budget [expr {0.2 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Give each port a fifth of the cycle outside the block
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $port_budget $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $port_budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Report each kind of path on its own
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from $data_inputs -to [all_outputs]
