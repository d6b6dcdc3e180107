# Static timing at the slow corner

set top $::env(SYNTH_TOP)
set name $::env(SYNTH_NAME)
set out_dir $::env(SYNTH_OUT)

puts "sta: $name, reading libraries and netlist"
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}

# Units built on their own come in as their timing models
set models {}
if {[info exists ::env(SYNTH_MODELS)]} {
  set models $::env(SYNTH_MODELS)
}
foreach model $models {
  read_liberty [lindex $model 1]
}
read_verilog [file join $out_dir netlist.v]
link_design $top
read_sdc $::env(SYNTH_SDC)

# Paths into, out of and through the models are grouped with those of the
# flops, since a model's inputs and outputs stand for flops inside its unit
set model_cells {}
foreach model $models {
  lappend model_cells {*}[get_cells -quiet -filter "ref_name == [lindex $model 0]" *]
}
if {[llength $model_cells] > 0} {
  set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
  set sequential [concat [all_registers -cells] $model_cells]
  group_path -name reg2reg -from $sequential -to $sequential
  group_path -name in2reg -from $data_inputs -to $sequential
  group_path -name reg2out -from $sequential -to [all_outputs]
  puts "sta: $name, [llength $model_cells] unit instances read as timing models"
}

# Time data pins only, because resets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Flops whose reset or set pin the synchronizer drives, through inverters and
# buffers
proc reset_sync_loads {} {
  set async_pins {}
  set seen {}
  set frontier [get_pins -quiet -of_objects [get_cells -quiet u_reset_sync.sync_q*] \
    -filter "direction == output"]
  while {[llength $frontier] > 0} {
    set next {}
    foreach pin $frontier {
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq "" || [lsearch -exact $seen [get_full_name $net]] >= 0} {
        continue
      }
      lappend seen [get_full_name $net]
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        set cell [get_cells -of_objects $load]
        set port [get_property $load lib_pin_name]
        if {[regexp {^(INV|BUF|HB)} [get_property $cell ref_name]]} {
          lappend next {*}[get_pins -of_objects $cell -filter "direction == output"]
        } elseif {$port eq "RESETN" || $port eq "SETN"} {
          lappend async_pins $load
        }
      }
    }
    set frontier $next
  }
  return $async_pins
}

# The internal reset is one unbuffered net to every flop before placement.
# Treat it as ideal and do not time through the reset-to-output arcs of the
# flops it drives. OpenSTA ignores set_ideal_network, so the arcs are disabled
# one by one. The ready flops are reset by rst_ni and stay timed as data.
set reset_loads [reset_sync_loads]
foreach pin $reset_loads {
  set_disable_timing -from [get_property $pin lib_pin_name] -to QN [get_cells -of_objects $pin]
}
if {[llength $reset_loads] > 0} {
  puts "sta: $name, [llength $reset_loads] reset pins driven by the synchronizer left out"
}

# Full report of the worst paths
set report [file join $out_dir timing.txt]
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
report_checks -path_delay min -digits 1 >> $report

# Count the cells a path passes through after it is launched, buffers included
proc logic_depth {path_end} {
  set depth -1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      set depth [expr {max($depth, 0)}]
    } elseif {[get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  return [expr {max($depth, 0)}]
}

# One line per path group, then the worst path overall
proc worst_line {label args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    return "$label|none|-|-|-"
  }
  set path_end [lindex $ends 0]
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  return "$label|[format %.0f $slack]|$start|$end|[logic_depth $path_end]"
}

# Paths inside the units are timed in their own runs, so take the worst of
# them from their summaries
set inside {}
foreach model $models {
  set unit [lindex $model 0]
  set unit_summary [file join [file dirname [lindex $model 1]] summary.txt]
  set unit_line {}
  if {![catch {open $unit_summary} unit_file]} {
    set unit_line [lsearch -inline [split [read $unit_file] "\n"] reg2reg|*]
    close $unit_file
  }
  lassign [split $unit_line |] -> slack start end depth
  if {![string is integer -strict $slack]} {
    puts stderr "sta: FAILED, no reg2reg result for unit $unit in $unit_summary"
    exit 1
  }
  if {$inside eq "" || $slack < [lindex $inside 0]} {
    set inside [list $slack $unit/$start $unit/$end $depth]
  }
}

# Combinational arcs of each model, input to output, by port name without
# the bit index
proc model_arcs {lib_file} {
  set arcs {}
  set file [open $lib_file]
  set pin {}
  set related {}
  while {[gets $file line] >= 0} {
    if {[regexp {^    pin\("([^"]+)"\)} $line -> name]} {
      set pin [regsub {\[\d+\]$} $name {}]
    } elseif {[regexp {related_pin : "([^"]+)"} $line -> name]} {
      set related [regsub {\[\d+\]$} $name {}]
    } elseif {[string match "*timing_type : combinational;*" $line]} {
      dict set arcs "$related $pin" 1
    }
  }
  close $file
  return [dict keys $arcs]
}

# Ports of model instances, by unit and port name without the bit index
proc is_model_pin {pin} {
  if {[get_property $pin is_port]} {
    return 0
  }
  set cell [get_cells -of_objects $pin]
  return [expr {[lsearch -exact $::model_names [get_property $cell ref_name]] >= 0}]
}

proc model_of {pin} {
  return [get_property [get_cells -of_objects $pin] ref_name]
}

proc port_of {pin} {
  return [regsub {\[\d+\]$} [get_property $pin lib_pin_name] {}]
}

proc keep_budget {unit port slack fraction} {
  set key "$unit $port"
  if {![dict exists $::budgets $key] || [lindex [dict get $::budgets $key] 0] > $slack} {
    dict set ::budgets $key [list $slack $fraction]
  }
}

# List every path that passes through a unit with no flop, so crosses two unit
# boundaries in one cycle, once per unit port pair with its worst slack
set clk_period [get_property [get_clocks clk] period]
set model_names {}
foreach model $models {
  lappend model_names [lindex $model 0]
}
set budgets {}
set crossing_lines {}
foreach model $models {
  lassign $model cell_name lib_file
  set arcs [model_arcs $lib_file]
  if {[llength $arcs] == 0} {
    continue
  }
  set port_pins {}
  foreach cell [get_cells -quiet -filter "ref_name == $cell_name" *] {
    foreach pin [get_pins -of_objects $cell] {
      dict lappend port_pins [port_of $pin] $pin
    }
  }
  foreach arc $arcs {
    lassign $arc in_port out_port
    set through_in [dict get $port_pins $in_port]
    set through_out [dict get $port_pins $out_port]
    set ends [find_timing_paths -path_delay max -through $through_in -through $through_out \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      continue
    }
    set path_end [lindex $ends 0]
    set slack [get_property $path_end slack]
    lappend crossing_lines [list [format %.0f $slack] $cell_name \
      $in_port $out_port [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]

    # Split the cycle among the three parts of the path, before, inside and
    # after the unit. Each part gets the time it takes, raised to a fifth of
    # the cycle where the path has room, and the rest of the cycle is shared
    # in proportion to the time taken. A port takes its budget from its path
    # with the least slack.
    set t_in {}
    set t_out {}
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if {$t_in eq "" && [lsearch -exact $through_in $pin] >= 0} {
        set t_in [get_property $point arrival]
      } elseif {$t_in ne "" && [lsearch -exact $through_out $pin] >= 0} {
        set t_out [get_property $point arrival]
      }
    }
    set parts [list $t_in [expr {$t_out - $t_in}] [expr {$clk_period - $slack - $t_out}]]
    set floor [expr {0.2 * $clk_period}]
    set shares {}
    foreach part $parts {
      lappend shares [expr {max($part, $floor)}]
    }
    if {[tcl::mathop::+ {*}$shares] > $clk_period} {
      set shares $parts
    }
    set spare [expr {$clk_period - [tcl::mathop::+ {*}$shares]}]
    set taken [expr {$clk_period - $slack}]
    lassign [lmap share $shares part $parts {expr {$share + $spare * $part / $taken}}] \
      share_before share_inside
    set before [expr {$share_before / $clk_period}]
    set after [expr {1.0 - ($share_before + $share_inside) / $clk_period}]
    keep_budget $cell_name $in_port $slack $before
    keep_budget $cell_name $out_port $slack $after
    set start_pin [get_property $path_end startpoint]
    if {[is_model_pin $start_pin]} {
      keep_budget [model_of $start_pin] [port_of $start_pin] $slack [expr {1.0 - $before}]
    }
    set end_pin [get_property $path_end endpoint]
    if {[is_model_pin $end_pin]} {
      keep_budget [model_of $end_pin] [port_of $end_pin] $slack [expr {1.0 - $after}]
    }
  }
}
if {[llength $models] > 0} {
  set crossing [open [file join $out_dir crossing.txt] w]
  puts $crossing "# slack unit input output worst_startpoint worst_endpoint"
  foreach line [lsort -integer -index 0 $crossing_lines] {
    puts $crossing [join $line " "]
  }
  close $crossing
  puts "sta: $name, [llength $crossing_lines] unit port pairs crossed in one cycle"

  # Fraction of the cycle outside the unit on each port of such a path
  set budget_file [open [file join $out_dir budgets.txt] w]
  puts $budget_file "# unit port fraction_outside slack_of_its_path"
  foreach key [lsort [dict keys $budgets]] {
    lassign [dict get $budgets $key] slack fraction
    puts $budget_file "$key [format %.3f $fraction] [format %.0f $slack]"
  }
  close $budget_file
}

set summary [open [file join $out_dir summary.txt] w]
set all_line [worst_line all]
if {$inside ne ""} {
  set top_slack [lindex [split $all_line |] 1]
  if {![string is integer -strict $top_slack] || [lindex $inside 0] < $top_slack} {
    set all_line "all|[join $inside |]"
  }
}
puts $summary $all_line
foreach group {reg2reg in2reg reg2out in2out} {
  puts $summary [worst_line $group -path_group $group]
}
set tns [format %.0f [total_negative_slack -max]]
puts $summary "tns|$tns|-|-"
if {$inside ne ""} {
  puts $summary "inside|[join $inside |]"
}
close $summary
puts "sta: $name done, report in $report"
exit
