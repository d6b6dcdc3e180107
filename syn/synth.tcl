# Synthesis for ASAP7

set start_ms [clock milliseconds]

proc progress {message} {
  set seconds [expr {([clock milliseconds] - $::start_ms) / 1000}]
  yosys log -stdout "synth: \[${seconds} s\] $message"
}

proc fail {message} {
  puts stderr "synth: FAILED, $message"
  exit 1
}

if {$argc < 5} {
  puts stderr "usage: yosys -c syn/synth.tcl -- TOP FILELIST OUT_DIR CLOCK_PS \[NAME=VALUE\]... LIB..."
  exit 2
}
set top [lindex $argv 0]
set file_list [lindex $argv 1]
set out_dir [lindex $argv 2]
set clock_ps [lindex $argv 3]
set params {}
set libs {}
foreach arg [lrange $argv 4 end] {
  if {[string first = $arg] >= 0} {
    lappend params -G $arg
  } else {
    lappend libs $arg
  }
}
set cell_libs [lsearch -all -inline -not $libs *fake*]
set seq_lib [lsearch -inline $cell_libs *SEQ*]
set buffer_cell BUFx2_ASAP7_75t_R
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Cells and macros are black boxes with Liberty timing
foreach lib $libs {
  yosys read_liberty -lib $lib
}

# Units listed in SYNTH_MODELS stay black boxes, each an instance of its
# timing model. An entry is the model's cell name, its Liberty file, the
# module and the parameters the model was built with.
set models {}
if {[info exists ::env(SYNTH_MODELS)]} {
  set models $::env(SYNTH_MODELS)
}
set blackbox_args {}
foreach model $models {
  lassign $model name lib module
  yosys read_liberty -lib $lib
  if {[lsearch -exact $blackbox_args $module] < 0} {
    lappend blackbox_args --blackboxed-module $module
  }
}

# Read and elaborate, with the RAM wrappers on their macro branch
progress "reading $file_list, top $top $params"
if {[catch {
  yosys read_slang -D EMB_ASAP7_MACROS -f $file_list --top $top {*}$params --unroll-limit 1000000 \
    {*}$blackbox_args
} message]} {
  fail "$top does not elaborate: $message"
}

# Give each black box the model of its parameters. Models built under another
# name than their module are matched first, and every instance left must have
# the parameters of the model that keeps the module name.
proc object_count {args} {
  set text [yosys tee -q -s result.string select -count {*}$args]
  if {![regexp {(\d+) objects} $text -> count]} {
    fail "cannot count the selection $args"
  }
  return $count
}

# Yosys prints a parameter as a decimal or as a width and binary digits
proc parameter_value {text} {
  if {[regexp {^(\d+)'([01]+)$} $text -> width bits]} {
    return [expr "0b$bits"]
  }
  return $text
}

# Select the instances of a module whose parameters equal the overrides, each
# matched in the form that Yosys prints it
proc parameter_select {module overrides} {
  set dump [yosys tee -q -s result.string dump t:$module]
  set select [list t:$module]
  foreach override $overrides {
    lassign [split $override =] parameter value
    set forms {}
    foreach {-> printed} [regexp -all -inline "parameter \\\\$parameter (\\S+)" $dump] {
      if {[parameter_value $printed] == $value && [lsearch -exact $forms $printed] < 0} {
        lappend forms $printed
      }
    }
    if {[llength $forms] == 0} {
      return {}
    }
    lappend select {*}[lmap form $forms {string cat r:$parameter=$form}]
    if {[llength $forms] > 1} {
      lappend select {*}[lrepeat [expr {[llength $forms] - 1}] %u]
    }
    lappend select %i
  }
  return $select
}

foreach model $models {
  lassign $model name lib module
  if {$name ne $module} {
    set select [parameter_select $module [lrange $model 3 end]]
    set count [expr {$select eq "" ? 0 : [object_count {*}$select]}]
    if {$count == 0} {
      fail "no instance of $module fits model $name"
    }
    yosys setparam -type $name {*}$select
    progress "model $name for $count instances of $module"
  }
}
foreach model $models {
  lassign $model name lib module
  if {$name ne $module} {
    continue
  }
  set select [parameter_select $module [lrange $model 3 end]]
  set matching [expr {$select eq "" ? 0 : [object_count {*}$select]}]
  if {$matching != [object_count t:$module]} {
    fail "an instance of $module has parameters other than [lrange $model 3 end], and no model fits it"
  }
  set count [object_count t:$name]
  if {$count == 0} {
    fail "no instance of $module uses model $name"
  }
  progress "model $name for $count instances"
}

# The timing netlist carries no parameters, so drop them from the black boxes
if {[llength $models] > 0} {
  set model_select [lmap model $models {string cat t: [lindex $model 0]}]
  set dump [yosys tee -q -s result.string dump {*}$model_select]
  set unset_args {}
  foreach {-> parameter} [regexp -all -inline {parameter \\(\S+)} $dump] {
    if {[lsearch -exact $unset_args $parameter] < 0} {
      lappend unset_args -unset $parameter
    }
  }
  if {[llength $unset_args] > 0} {
    yosys setparam {*}$unset_args {*}$model_select
  }
}
yosys hierarchy -check -top $top

# Keep the nets named in SYNTH_KEEP_NETS, which only the gate-level build sets,
# so that its testbench can read them by name. A missing net stops the run.
set keep_nets {}
if {[info exists ::env(SYNTH_KEEP_NETS)]} {
  set keep_nets $::env(SYNTH_KEEP_NETS)
}
foreach net $keep_nets {
  yosys select -assert-count 1 $top/w:$net
  yosys setattr -set keep 1 $top/w:$net
  progress "keeping net $net"
}

# Coarse synthesis, then reject large arrays left outside the wrappers
progress "coarse synthesis"
yosys synth -top $top -flatten -run begin:fine
set flop_limit 4096
foreach line [split [yosys tee -q -s result.string select -list t:\$mem_v2] "\n"] {
  if {$line eq ""} {
    continue
  }
  set cell [lindex [split $line /] end]
  set module [lindex [split $line /] 0]
  set size [yosys tee -q -s result.string dump $line]
  if {[regexp {parameter \\SIZE (\d+)} $size -> words] &&
      [regexp {parameter \\WIDTH (\d+)} $size -> width]} {
    set bits [expr {$words * $width}]
    progress "array $cell: $words x $width bits"
    if {$bits > $flop_limit} {
      fail "array $cell in $module holds $bits bits, over $flop_limit, and needs a RAM wrapper"
    }
  }
}

# Fine synthesis and technology mapping
progress "fine synthesis"
yosys synth -top $top -flatten -run fine:check
progress "mapping flip-flops"
set dont_use_args {}
foreach pattern $dont_use {
  lappend dont_use_args -dont_use $pattern
}

# Name every flip-flop after its register so that paths read clearly
yosys rename -wire -suffix _reg t:\$_*FF*_
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args
yosys opt -purge

progress "mapping logic with abc, target $clock_ps ps"
set constr_file [file join $out_dir abc.constr]
set constr [open $constr_file w]
puts $constr "set_driving_cell $buffer_cell"
puts $constr "set_load 3.898"
close $constr
set liberty_args {}
foreach lib $cell_libs {
  lappend liberty_args -liberty $lib
}
# Balance XOR trees with one SOP pass before the delay-driven mapping, which
# the stock script leaves as long chains
set abc_script [join {
  "+&get -n" &st &dch &nf &st &syn2 "&if -g -K 6" &synch2 "&nf {D}" &put
  "buffer -c" topo "stime -c" "upsize -c" "dnsize -c"
} ";"]
yosys abc -D $clock_ps -script $abc_script -constr $constr_file {*}$liberty_args {*}$dont_use_args

# Tie constants and clean up for the timing netlist
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
# Leave kept nets whole, as the testbench reads them as vectors
if {[llength $keep_nets] > 0} {
  yosys select -set kept {*}[lmap net $keep_nets {string cat $top/w: $net}]
  yosys splitnets w:* @kept %d
} else {
  yosys splitnets
}
yosys insbuf -buf $buffer_cell A Y
yosys opt_clean -purge
yosys check -assert

# Cells, area and netlist
set all_liberty {}
foreach lib [concat $libs [lmap model $models {lindex $model 1}]] {
  lappend all_liberty -liberty $lib
}
yosys tee -q -o [file join $out_dir stat.txt] stat {*}$all_liberty
yosys write_verilog -noattr -noexpr -nohex -nodec [file join $out_dir netlist.v]
progress "$top mapped, netlist in [file join $out_dir netlist.v]"
