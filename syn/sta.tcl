# Static timing at the slow corner

set top $::env(SYNTH_TOP)
set name $::env(SYNTH_NAME)
set out_dir $::env(SYNTH_OUT)

puts "sta: $name, reading libraries and netlist"
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog [file join $out_dir netlist.v]
link_design $top
read_sdc $::env(SYNTH_SDC)

# Time data pins only, because resets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Full report of the worst paths
set report [file join $out_dir timing.txt]
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
report_checks -path_delay min -digits 1 >> $report

# One line per path group, then the worst path overall
proc worst_line {label args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    return "$label|none|-|-"
  }
  set path_end [lindex $ends 0]
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  return "$label|[format %.0f $slack]|$start|$end"
}

set summary [open [file join $out_dir summary.txt] w]
puts $summary [worst_line all]
foreach group {reg2reg in2reg reg2out in2out} {
  puts $summary [worst_line $group -path_group $group]
}
set tns [format %.0f [total_negative_slack -max]]
puts $summary "tns|$tns|-|-"

# Worst path again without the reset synchronizer, whose one flop drives every
# reset pin with no buffer tree before placement
set sync [get_cells -quiet u_reset_sync*]
if {[llength $sync] > 0} {
  set_false_path -from $sync
  puts $summary [worst_line without_reset_sync]
}
close $summary
puts "sta: $name done, report in $report"
exit
