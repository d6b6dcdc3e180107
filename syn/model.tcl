# Timing model of a unit

set top $::env(SYNTH_TOP)
set name $::env(SYNTH_NAME)
set out_dir $::env(SYNTH_OUT)
set period $::env(SYNTH_CLOCK_PS)
set start_ms [clock milliseconds]

proc progress {message} {
  set seconds [expr {([clock milliseconds] - $::start_ms) / 1000}]
  puts "model: \[${seconds} s\] $::name, $message"
}

progress "reading libraries and netlist"
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
read_verilog [file join $out_dir netlist.v]
link_design $top
set sta_recovery_removal_checks_enabled 0

# The reset is left out of timing before placement, so its pin has no arcs
set clock_port clk_i
set reset_port rst_ni
set data_inputs {}
set outputs {}
set open_ports {}
set shared_outputs {}
set plain_outputs {}
foreach port [get_ports *] {
  set port_name [get_full_name $port]
  set direction [get_property $port direction]
  if {$direction eq "output"} {
    lappend outputs $port_name
  } elseif {$port_name ne $clock_port && $port_name ne $reset_port} {
    lappend data_inputs $port_name
  }

  # A port with nothing on its net inside the unit gets no arcs
  set net [get_nets -quiet $port_name]
  set other [expr {$direction eq "output" ? "output" : "input"}]
  if {$net eq "" || [llength [get_pins -quiet -of_objects $net -filter "direction == $other"]] == 0} {
    dict set open_ports $port_name 1
  }
  if {$direction eq "output"} {
    if {$net ne "" && [llength [get_pins -quiet -of_objects $net -filter "direction == input"]] > 0} {
      lappend shared_outputs $port_name
    } else {
      lappend plain_outputs $port_name
    }
  }
}

create_clock -name clk -period $period [get_ports $clock_port]
create_clock -name io -period $period
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $data_inputs]

# Output loads of the delay tables, in fF. While one output is swept, every
# other output keeps the load that the unit budgets give it, because an output
# net can also drive logic inside the unit.
set loads {1 3 10 30 100 300}
set nominal_load 3.898

# Return a slack, or nothing when no constrained path passes the port
proc port_slack {port property} {
  if {[dict exists $::open_ports $port]} {
    return {}
  }
  set slack [get_property [get_ports $port] $property]
  if {![string is double -strict $slack] || abs($slack) > 1e9} {
    return {}
  }
  return $slack
}

# Record the arrival and slew of each output at the present loads
proc record_outputs {ports arrival_name slew_name} {
  upvar #0 $arrival_name arrival $slew_name slew
  foreach port $ports {
    foreach edge {rise fall} {
      set slack [port_slack $port slack_max_$edge]
      if {$slack ne ""} {
        lappend arrival($port,$edge) [expr {$::period - $slack}]
        lappend slew($port,$edge) [get_property [get_ports $port] slew_max_$edge]
      }
    }
  }
}

# Sweep each output whose net also drives logic inside the unit alone, and the
# others together, since their loads change no other path
proc sweep_outputs {arrival_name slew_name} {
  set_load $::nominal_load [get_ports $::outputs]
  if {[llength $::plain_outputs] > 0} {
    foreach load $::loads {
      set_load $load [get_ports $::plain_outputs]
      record_outputs $::plain_outputs $arrival_name $slew_name
    }
    set_load $::nominal_load [get_ports $::plain_outputs]
  }
  foreach port $::shared_outputs {
    foreach load $::loads {
      set_load $load [get_ports $port]
      record_outputs [list $port] $arrival_name $slew_name
    }
    set_load $::nominal_load [get_ports $port]
  }
}

# Find setup and hold at each input, with every input arriving at the clock
# edge and no output constrained
progress "setup and hold at [llength $data_inputs] inputs"
set_input_delay 0 -clock clk [get_ports $data_inputs]
foreach port $data_inputs {
  foreach edge {rise fall} {
    set slack [port_slack $port slack_max_$edge]
    if {$slack ne ""} {
      set setup($port,$edge) [expr {$period - $slack}]
    }
    set slack [port_slack $port slack_min_$edge]
    if {$slack ne ""} {
      set hold($port,$edge) [expr {-$slack}]
    }
  }
}
unset_input_delay [get_ports $data_inputs]

# Find the clock-to-output delay and slew of each output at every load
progress "clock to output at [llength $outputs] outputs, [llength $shared_outputs] of them swept alone"
set_output_delay 0 -clock clk [get_ports $outputs]
sweep_outputs clocked clocked_slew
unset_output_delay [get_ports $outputs]

# Time inputs to outputs alone on a virtual clock. The false paths leave out
# every path that starts or ends at a flop or macro of the unit.
set_input_delay 0 -clock io [get_ports $data_inputs]
set_output_delay 0 -clock io [get_ports $outputs]
set_false_path -from [get_clocks clk]
set_false_path -to [get_clocks clk]
set through_inputs {}
set through_outputs {}
foreach port $data_inputs {
  if {[port_slack $port slack_max] ne ""} {
    lappend through_inputs $port
  }
}
progress "[llength $through_inputs] inputs reach an output without a flop"

# Record how each output's arrival and slew grow with its load
if {[llength $through_inputs] > 0} {
  set_load $nominal_load [get_ports $outputs]
  foreach port $outputs {
    foreach edge {rise fall} {
      set slack [port_slack $port slack_max_$edge]
      if {$slack ne ""} {
        set through_base($port,$edge) [expr {$period - $slack}]
      }
    }
  }
  sweep_outputs through_arrival through_slew
}

# Take the worst delay from each such input to each output it reaches, at the
# budgeted load
set path_limit [expr {2 * [llength $outputs]}]
set searched 0
foreach input $through_inputs {
  if {[incr searched] % 500 == 0} {
    progress "searched $searched of [llength $through_inputs] inputs"
  }
  foreach edge {rise fall} {
    foreach path_end [find_timing_paths -from [get_ports $input] -${edge}_to [get_ports $outputs] \
                        -path_delay max -group_path_count $path_limit -endpoint_path_count 1] {
      set output [get_full_name [get_property $path_end endpoint]]
      set delay [expr {$period - [get_property $path_end slack]}]
      if {![info exists through($input,$output,$edge)] || $delay > $through($input,$output,$edge)} {
        set through($input,$output,$edge) $delay
      }
      dict lappend through_outputs $input $output
    }
  }
}

# Sum the pin capacitance on the net of each input
proc pin_load {port} {
  set total 0.0
  set net [get_nets -quiet $port]
  if {$net eq ""} {
    return $total
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "input"} {
      continue
    }
    set key "[get_property [get_cells -of_objects $pin] ref_name]/[get_property $pin lib_pin_name]"
    if {![info exists ::pin_cap($key)]} {
      set ::pin_cap($key) [get_property [lindex [get_lib_pins */$key] 0] capacitance]
    }
    set total [expr {$total + $::pin_cap($key)}]
  }
  return $total
}

# Take the area from the synthesis statistics
set area 0
set stat_file [open [file join $out_dir stat.txt]]
foreach line [split [read $stat_file] "\n"] {
  regexp {Chip area for (?:top )?module .*: ([0-9.]+)} $line -> area
}
close $stat_file

# Liberty text
proc values {numbers} {
  return "\"[join [lmap number $numbers {format %.3f $number}] {, }]\""
}

proc table_group {kind numbers} {
  return "          $kind (load) {\n            values ([values $numbers]);\n          }\n"
}

proc check_group {port kind type related} {
  upvar #0 $kind constraint
  set text ""
  foreach edge {rise fall} {
    if {[info exists constraint($port,$edge)]} {
      append text "          ${edge}_constraint (scalar) {\n"
      append text "            values ([values [list $constraint($port,$edge)]]);\n          }\n"
    }
  }
  if {$text eq ""} {
    return ""
  }
  return "        timing () {\n          related_pin : \"$related\";\n          timing_type : $type;\n$text        }\n"
}

proc pin_text {port} {
  global clock_port reset_port through through_outputs through_base through_arrival through_slew
  global clocked clocked_slew
  set text "      pin (\"$port\") {\n"
  if {[lsearch -exact $::outputs $port] >= 0} {
    append text "        direction : output;\n"
    set arcs {}
    if {[info exists clocked($port,rise)] || [info exists clocked($port,fall)]} {
      set arc "        timing () {\n          related_pin : \"$clock_port\";\n"
      append arc "          timing_type : rising_edge;\n"
      foreach edge {rise fall} {
        if {[info exists clocked($port,$edge)]} {
          append arc [table_group cell_$edge $clocked($port,$edge)]
          append arc [table_group ${edge}_transition $clocked_slew($port,$edge)]
        }
      }
      append arc "        }\n"
      lappend arcs $arc
    }
    foreach input [dict keys $through_outputs] {
      if {[lsearch -exact [dict get $through_outputs $input] $port] < 0} {
        continue
      }
      set arc "        timing () {\n          related_pin : \"$input\";\n"
      append arc "          timing_sense : non_unate;\n          timing_type : combinational;\n"
      foreach edge {rise fall} {
        if {[info exists through($input,$port,$edge)] && [info exists through_base($port,$edge)]} {
          set base $through_base($port,$edge)
          set delays [lmap arrival $through_arrival($port,$edge) {
            expr {$through($input,$port,$edge) + $arrival - $base}
          }]
          append arc [table_group cell_$edge $delays]
          append arc [table_group ${edge}_transition $through_slew($port,$edge)]
        }
      }
      append arc "        }\n"
      lappend arcs $arc
    }
    append text [join $arcs ""]
  } else {
    append text "        direction : input;\n"
    append text "        capacitance : [format %.4f [pin_load $port]];\n"
    if {$port eq $clock_port} {
      append text "        clock : true;\n"
    } elseif {$port ne $reset_port} {
      append text [check_group $port setup setup_rising $clock_port]
      append text [check_group $port hold hold_rising $clock_port]
    }
  }
  append text "      }\n"
  return $text
}

# Group the port bits into buses
set scalars {}
set buses {}
foreach port [concat [list $clock_port $reset_port] $data_inputs $outputs] {
  if {[regexp {^(.*)\[(\d+)\]$} $port -> base index]} {
    dict lappend buses $base $index
  } elseif {[lsearch -exact $scalars $port] < 0 && [get_ports -quiet $port] ne ""} {
    lappend scalars $port
  }
}

progress "writing the model"
# Write to a scratch file first, so that a run that stops leaves no model
set model [file join $out_dir model.lib]
set lib [open $model.part w]
puts $lib "library (${name}_model) {
  delay_model : table_lookup;
  time_unit : \"1ps\";
  voltage_unit : \"1V\";
  current_unit : \"1mA\";
  pulling_resistance_unit : \"1kohm\";
  leakage_power_unit : \"1pW\";
  capacitive_load_unit (1, ff);
  input_threshold_pct_rise : 50;
  input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50;
  output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 10;
  slew_lower_threshold_pct_fall : 10;
  slew_upper_threshold_pct_rise : 90;
  slew_upper_threshold_pct_fall : 90;
  nom_process : 1.0;
  nom_voltage : 0.63;
  nom_temperature : 100.0;
  lu_table_template (load) {
    variable_1 : total_output_net_capacitance;
    index_1 ([values $loads]);
  }"
dict for {base indices} $buses {
  set msb [tcl::mathfunc::max {*}$indices]
  set lsb [tcl::mathfunc::min {*}$indices]
  puts $lib "  type (${base}_bus) {
    base_type : array;
    data_type : bit;
    bit_width : [expr {$msb - $lsb + 1}];
    bit_from : $msb;
    bit_to : $lsb;
  }"
}
puts $lib "  cell ($name) {\n    area : $area;\n    is_macro_cell : true;"
foreach port $scalars {
  puts -nonewline $lib [pin_text $port]
}
dict for {base indices} $buses {
  set direction [expr {[lsearch -exact $outputs "$base\[[lindex $indices 0]\]"] >= 0 ? "output" : "input"}]
  puts $lib "    bus ($base) {\n      bus_type : ${base}_bus;\n      direction : $direction;"
  foreach index [lsort -integer -decreasing $indices] {
    puts -nonewline $lib [pin_text "$base\[$index\]"]
  }
  puts $lib "    }"
}
puts $lib "  }\n}"
close $lib
file rename -force $model.part $model
progress "model written to $model"
exit
