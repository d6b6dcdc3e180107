# Core clock and port budgets

set clk_period 2604
set port_budget [expr {0.2 * $clk_period}]

# Every output holds its value for this long after the clock at its unit's
# registers, and every input is credited with no more. It is the fastest
# clock-to-output of a flip-flop at the fast corner: DFFHQNx1_ASAP7_75t_R,
# 32.2 ps from CLK to QN at 5 ps slew and 0.72 fF in the RVT FF library
# (asap7sc7p5t_SEQ_RVT_FF_nldm_220123).
set port_min 33

# Hold margin for the skew between the clock trees of two units, whose
# insertion delays are balanced by the chip's tree only to within a few
# buffers. It applies inside a unit too, where it only adds margin.
set tree_skew 20

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -hold $tree_skew [get_clocks clk]

# Reference the port delays to the clock at one flip-flop of the unit, the
# first by name, so that after clock tree synthesis they follow the unit's own
# insertion delay at each corner. Before it the clock is ideal, and the pin
# sees the clock edge.
set design_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : $::env(SYNTH_TOP)}]
set flop_clocks {}
foreach clock_pin [all_registers -edge_triggered -clock_pins] {
  set flop [get_cells -of_objects $clock_pin]
  if {[string match DFF* [get_property $flop ref_name]]} {
    lappend flop_clocks [list [get_full_name $flop] $clock_pin]
  }
}
set reference [list -reference_pin [lindex [lsort -index 0 $flop_clocks] 0 1]]

# A fifth of the cycle outside the unit on every port whose other side is a
# register or a register's logic alone
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk {*}$reference -max $port_budget $data_inputs
set_input_delay -clock clk {*}$reference -min $port_min $data_inputs
set_output_delay -clock clk {*}$reference -max $port_budget [all_outputs]
set_output_delay -clock clk {*}$reference -min [expr {-$port_min}] [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Ports on paths that cross two unit boundaries in one cycle, with the
# fraction of the cycle left outside the unit, so that the units on such a
# path share one cycle
set combined_budgets {
}
if {[dict exists $combined_budgets $design_name]} {
  dict for {port fraction} [dict get $combined_budgets $design_name] {
    set ports [get_ports $port]
    set delay [expr {$fraction * $clk_period}]
    if {[get_property [lindex $ports 0] direction] eq "output"} {
      set_output_delay -clock clk {*}$reference -max $delay $ports
    } else {
      set_input_delay -clock clk {*}$reference -max $delay $ports
    }
  }
}

# Report each kind of path on its own
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2reg -from $data_inputs -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from $data_inputs -to [all_outputs]
