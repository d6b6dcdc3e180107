# Core clock and port budgets

set clk_period 2604
set port_budget [expr {0.2 * $clk_period}]

# Every output holds its value for this long after the clock at its unit's
# registers, and every input is credited with no more. It is the fastest
# clock-to-output of a flip-flop at the fast corner: DFFHQNx1_ASAP7_75t_R,
# 32.2 ps from CLK to QN at 5 ps slew and 0.72 fF in the RVT FF library
# (asap7sc7p5t_SEQ_RVT_FF_nldm_220123).
set port_min 33

# Skew between the clock trees of two units, whose insertion delays are
# balanced by the chip's tree only to within a few buffers. A path from one
# unit into another can lose it on either edge, so it is charged to setup as
# well as hold. It applies inside a unit too, where it only adds margin.
set tree_skew 20

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup $tree_skew [get_clocks clk]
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

# Ports on paths that pass through a unit with no flop, so cross two unit
# boundaries in one cycle, with the fraction of the cycle outside the unit.
# Each path's cycle is shared among the parts before, inside and after the
# unit: each part gets the time it took in the whole core at 32 ports, raised
# to a fifth of the cycle where the path has room, plus a share of the rest
# in proportion to that time. A port takes the share of its path with the
# least slack. The figures are budgets.txt of make synth, unit emb_cioq_32p,
# on the RTL of commit 111c41a. The slice's thresholds, weight and fence later
# became registered copies inside the slice, so they are off these paths and
# have no entry. The control block's cfg_o keeps the share that its path through
# the slice gave it, which leaves the control block less time than its other
# paths need. The ports that carry the rows and reads of the next cycle to the
# input buffer's bank registers were added later still, and each takes the
# share of the port it runs beside: row_valid_o and row_valid_i for the row
# ports, rd_valid_o and rd_valid_i for the read ports.
#
# The matching that an engine hands each slice in phase 7, a cycle before the
# issue, runs from the engine's accept arbiter through the slice's select of
# the matched output into the slice's registers, so it is combinational on
# both sides of one boundary. The two units share its cycle in proportion to
# the time each took in its own run at a fifth of the cycle outside: 1,173 ps
# from the engine's clock to match_output_next_o and 513 ps from the slice's
# match_output_next_i to its registers, setup included.
set combined_budgets {
  emb_ctrl {
    cfg_o 0.656
    pready_o 0.497
    ready_i 0.261
  }
  emb_dequeue_seq {
    cancel_o 0.509
    flush_i 0.248
    mcast_xfer_i 0.214
    phase_i 0.257
    pop_addr_i 0.788
    pop_cls_o 0.526
    pop_count_o 0.479
    pop_head_bank_o 0.380
    pop_last_o 0.498
    pop_mcast_o 0.509
    pop_output_o 0.502
    pop_valid_o 0.513
    rd_valid_next_o 0.489
    rd_valid_o 0.489
    xfer_i 0.218
    xfer_valid_i 0.217
  }
  emb_egress_buffer {
    flush_start_o 0.750
    queue_valid_o 0.742
    start_cls_i 0.570
    start_i 0.508
  }
  emb_egress_sched {
    cfg_i 0.315
    credit_o 0.494
    flush_start_i 0.250
    pause_i 0.225
    phase_i 0.228
    queue_valid_i 0.258
    start_cls_o 0.430
    start_o 0.492
  }
  emb_ingress_port {
    alloc_addr_i 0.765
    alloc_bank_i 0.757
    alloc_cls_o 0.757
    alloc_mcast_o 0.741
    alloc_ok_i 0.722
    alloc_output_o 0.757
    alloc_req_o 0.439
    flush_i 0.314
    phase_i 0.257
    ready_i 0.266
    row_alloc_next_o 0.531
    row_data_next_o 0.531
    row_index_next_o 0.531
    row_load_o 0.531
    row_valid_next_o 0.531
    row_valid_o 0.531
    s_axis_tready_o 0.508
  }
  emb_match_engine {
    match_output_next_o 0.304
    match_output_o 0.794
    match_valid_o 0.728
  }
  emb_mcast_sched {
    can_take_i 0.217
    flush_i 0.253
    issue_i 0.227
    issue_o 0.460
    pause_i 0.214
    window_i 0.217
    xfer_o 0.786
  }
  emb_rb_credit {
    can_take_o 0.788
    cancel_i 0.491
    credit_i 0.506
    grant_i 0.685
    mcast_issue_i 0.540
  }
  emb_rb_slice {
    can_take_i 0.212
    flush_i 0.259
    grant_o 0.315
    issue_i 0.234
    keep_o 0.204
    match_output_i 0.206
    match_output_next_i 0.696
    match_valid_i 0.272
    pause_i 0.214
  }
  emb_voq_buffer {
    alloc_addr_o 0.235
    alloc_bank_o 0.243
    alloc_cls_i 0.243
    alloc_mcast_i 0.259
    alloc_ok_o 0.278
    alloc_output_i 0.243
    alloc_req_i 0.561
    cfg_i 0.334
    flush_o 0.747
    mcast_window_o 0.783
    pop_addr_o 0.212
    pop_cls_i 0.474
    pop_count_i 0.521
    pop_head_bank_i 0.620
    pop_last_i 0.502
    pop_mcast_i 0.491
    pop_output_i 0.498
    pop_valid_i 0.487
    rd_valid_i 0.511
    rd_valid_next_i 0.511
    row_alloc_next_i 0.469
    row_data_next_i 0.469
    row_index_next_i 0.469
    row_load_i 0.469
    row_valid_i 0.469
    row_valid_next_i 0.469
  }
}
if {[dict exists $combined_budgets $design_name]} {
  dict for {port fraction} [dict get $combined_budgets $design_name] {
    set ports [get_ports -quiet $port]
    if {[llength $ports] == 0} {
      set ports [get_ports "$port\[*\]"]
    }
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
