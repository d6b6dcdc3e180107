# Slot timer, pause mask and fence copies after synthesis

set start_ms [clock milliseconds]

proc progress {message} {
  set seconds [expr {([clock milliseconds] - $::start_ms) / 1000}]
  yosys log -stdout "slot copies: \[${seconds} s\] $message"
}

proc fail {message} {
  puts stderr "slot copies: FAILED, $message"
  exit 1
}

if {$argc != 2} {
  puts stderr "usage: yosys -c syn/slot_copies.tcl -- NUM_PORTS FILELIST"
  exit 2
}
set num_ports [lindex $argv 0]
set file_list [lindex $argv 1]

# Read the top level with every unit left as a black box
set units {emb_reset_sync emb_ctrl emb_ingress_port emb_voq_buffer emb_dequeue_seq
  emb_request_builder emb_match_engine emb_crossbar emb_egress_buffer emb_egress_sched emb_stats
  emb_input_drain emb_port_drain}
set blackbox_args {}
foreach unit $units {
  lappend blackbox_args --blackboxed-module $unit
}
progress "reading $file_list at $num_ports ports, units as black boxes"
if {[catch {yosys read_slang -f $file_list --top emb_cioq -G NUM_PORTS=$num_ports {*}$blackbox_args}]} {
  fail "$file_list does not elaborate"
}

# Run the generic flow, which merges flops with identical inputs
progress "synthesis"
yosys synth -top emb_cioq -flatten
yosys rename -wire -suffix _reg t:\$_*FF*_

# Count the flops of one register over all copies
proc count_flops {pattern} {
  set text [yosys tee -q -s result.string select -count {t:$_*FF*_} n:$pattern %i]
  if {![regexp {(\d+) objects} $text -> found]} {
    fail "cannot count the flops of $pattern"
  }
  return $found
}

# Check the phase of every copy and the issue enable of the slices, the egress buffers and the
# multicast scheduler
set copies [expr {6 * $num_ports + 3}]
set expected_phase [expr {3 * $copies}]
set expected_issue [expr {2 * $num_ports + 1}]
set phase_flops [count_flops *_time.phase_q*]
set issue_flops [count_flops *_time.issue_enable_q*]
progress "$phase_flops phase flops in $copies copies, $expected_phase expected"
progress "$issue_flops issue enable flops, $expected_issue expected"
if {$phase_flops != $expected_phase || $issue_flops != $expected_issue} {
  fail "synthesis merged or lost copies"
}

# Read the request builder alone, with its slices, credit unit and multicast scheduler as
# black boxes, for the pause mask and fence copies of every slice and the multicast scheduler
yosys design -reset
progress "reading the request builder at $num_ports ports"
if {[catch {yosys read_slang -f $file_list --top emb_request_builder -G NUM_PORTS=$num_ports \
    --blackboxed-module emb_rb_slice --blackboxed-module emb_rb_credit \
    --blackboxed-module emb_mcast_sched}]} {
  fail "the request builder does not elaborate"
}
progress "synthesis of the request builder"
yosys synth -top emb_request_builder -flatten
yosys rename -wire -suffix _reg t:\$_*FF*_

# Check every pause mask copy, one flop per output and class
set expected_pause [expr {($num_ports + 1) * $num_ports * 4}]
set pause_flops [count_flops pause_q*]
progress "$pause_flops pause mask flops, $expected_pause expected"
if {$pause_flops != $expected_pause} {
  fail "synthesis merged or lost pause mask copies"
}

# Check every fence copy, one flop per output
set expected_fence [expr {($num_ports + 1) * $num_ports}]
set fence_flops [count_flops fence_q*]
progress "$fence_flops fence flops, $expected_fence expected"
if {$fence_flops != $expected_fence} {
  fail "synthesis merged or lost fence copies"
}
progress "passed: every copy keeps its own registers"
