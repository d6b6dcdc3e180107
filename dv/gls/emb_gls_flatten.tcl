# Netlist to plain logic for Verilator

if {$argc < 3} {
  puts stderr "usage: yosys -c dv/gls/emb_gls_flatten.tcl -- NETLIST OUT_FILE LIB..."
  exit 2
}
set netlist [lindex $argv 0]
set out_file [lindex $argv 1]
set libs [lrange $argv 2 end]

# Read the cells with their Liberty functions, and the RAM macros as black boxes
# to be replaced by the models in syn/models
foreach lib $libs {
  if {[string match *fake* [file tail $lib]]} {
    yosys read_liberty -lib $lib
  } else {
    yosys read_liberty -ignore_miss_func $lib
  }
}
yosys log -stdout "gls: reading $netlist"
yosys read_verilog $netlist
yosys hierarchy -check -top emb_cioq

# Keep the observation nets that the testbench reads, which the netlist carries
# without their keep attribute
set keep_nets {}
if {[info exists ::env(GLS_KEEP_NETS)]} {
  set keep_nets $::env(GLS_KEEP_NETS)
}
foreach net $keep_nets {
  yosys select -assert-count 1 emb_cioq/w:$net
  yosys setattr -set keep 1 emb_cioq/w:$net
}

# Flatten and drop the wires of the cell pins and every cell no one reads, such
# as the second state bit of each set-reset flop
yosys log -stdout "gls: flattening"
yosys flatten
yosys opt_clean -purge
yosys check -assert

# Write the core alone, without the cell modules it no longer uses
yosys hierarchy -top emb_cioq
yosys write_verilog -noattr $out_file
yosys log -stdout "gls: plain netlist in $out_file"
