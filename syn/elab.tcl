# Elaboration check

set start_ms [clock milliseconds]

proc progress {message} {
  set seconds [expr {([clock milliseconds] - $::start_ms) / 1000}]
  yosys log -stdout "elab: \[${seconds} s\] $message"
}

# Count the objects a selection holds
proc count_selected {args} {
  set text [yosys tee -q -s result.string select -count {*}$args]
  if {![regexp {(\d+) objects} $text -> count]} {
    error "elab: cannot count selection $args"
  }
  return $count
}

if {$argc != 2} {
  puts stderr "usage: yosys -c syn/elab.tcl -- NUM_PORTS FILELIST"
  exit 2
}
set num_ports [lindex $argv 0]
set file_list [lindex $argv 1]
set top emb_cioq
if {![string is integer -strict $num_ports]} {
  puts stderr "elab: NUM_PORTS must be a number, got $num_ports"
  exit 2
}
if {![file readable $file_list]} {
  puts stderr "elab: cannot read file list $file_list"
  exit 2
}

# Read and elaborate
progress "reading $file_list, top $top, NUM_PORTS=$num_ports"
close [file tempfile diag_file elab_diag.txt]
set read_failed [catch {
  yosys tee -o $diag_file read_slang -f $file_list --top $top -G NUM_PORTS=$num_ports \
    --unroll-limit 1000000
}]

# Echo the frontend's messages, which -q keeps out of the console
set diag_channel [open $diag_file]
set diag_text [read $diag_channel]
close $diag_channel
file delete $diag_file
foreach line [split $diag_text "\n"] {
  if {[regexp {: (error|warning): } $line]} {
    puts stderr "elab: $line"
  }
}
if {$read_failed} {
  puts stderr "elab: FAILED, $file_list does not elaborate"
  exit 1
}
yosys hierarchy -check -top $top
yosys proc -noopt

# Make sure the file list and the requested port count agree
if {[count_selected $top/w:s_axis_tvalid_i] != 1} {
  puts stderr "elab: FAILED, $top has no s_axis_tvalid_i to check the port count on"
  exit 1
}
set port_wire [yosys tee -q -s result.string dump $top/w:s_axis_tvalid_i]
if {![regexp {wire width (\d+)} $port_wire -> port_width]} {
  set port_width 1
}
if {$port_width != $num_ports} {
  puts stderr "elab: FAILED, $file_list builds $port_width ports, not $num_ports"
  exit 1
}
progress "$file_list builds $port_width ports"

# Reject undriven variables, which the frontend ties to x through a buffer
progress "checking for undriven variables"
yosys setundef -anyseq t:\$buf
set undriven [count_selected t:\$anyseq]
if {$undriven != 0} {
  set driven [yosys tee -q -s result.string select -list t:\$anyseq %co3 w:* %i]
  foreach name [split $driven "\n"] {
    if {$name ne "" && ![string match {*/$*} $name]} {
      puts stderr "elab: undriven $name"
    }
  }
  puts stderr "elab: FAILED, $undriven undriven variables in $top"
  exit 1
}

# Flatten so that loops and drivers are seen across unit boundaries
progress "flattening"
yosys flatten
yosys opt_clean
yosys memory_collect
set cells [count_selected t:*]
progress "$cells cells after flattening"

# Reject latches
progress "checking for latches"
set latch_cells {t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*}
set latches [count_selected {*}$latch_cells]
if {$latches != 0} {
  puts stderr [yosys tee -q -s result.string select -list {*}$latch_cells]
  puts stderr "elab: FAILED, $latches latch cells in $top"
  exit 1
}

# Reject loops, undriven and multiply driven nets
progress "checking for combinational loops and driver faults"
yosys check -assert

progress "$top NUM_PORTS=$num_ports passed: $cells cells, no latch, no combinational loop, no undriven or multiply driven net"
