# Timing model of a unit

set top $::env(SYNTH_TOP)
set name $::env(SYNTH_NAME)
set out_dir $::env(SYNTH_OUT)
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

# Apply the clock, input drive and output load of the unit budget
read_sdc $::env(SYNTH_SDC)

# Leave the reset out of the model, as it is left out of timing before
# placement. Its arcs through the flops would otherwise reach every endpoint.
set sta_recovery_removal_checks_enabled 0
set_disable_timing [get_ports rst_ni]

# Write to a scratch file first, so that a run that stops leaves no model
set model [file join $out_dir model.lib]
progress "writing the model of [llength [all_inputs]] inputs and [llength [all_outputs]] outputs"
write_timing_model -library_name ${name}_model -cell_name $name $model.part
file rename -force $model.part $model
progress "model written to $model"
exit
