# Word-level netlist that keeps x

if {$argc < 2} {
  puts stderr "usage: yosys -c dv/gls/emb_gls_xprop.tcl -- FILELIST OUT_FILE \[NAME=VALUE\]..."
  exit 2
}
set file_list [lindex $argv 0]
set out_file [lindex $argv 1]
set params {}
foreach arg [lrange $argv 2 end] {
  lappend params -G $arg
}

# Read with the RAM wrappers on their flop branch
yosys log -stdout "gls: reading $file_list, $params"
yosys read_slang -f $file_list --top emb_cioq {*}$params --unroll-limit 1000000
yosys hierarchy -check -top emb_cioq

# Optimize at word level. Every pass keeps x, as a netlist run from unknown
# state must, and no pass may resolve a don't-care to 0 or 1.
yosys log -stdout "gls: word-level netlist with x kept"
yosys proc
yosys flatten
yosys opt -keepdc
yosys wreduce -keepdc
yosys memory -nomap

# Split bitwise multiplexers into gates, because write_verilog leaves them as
# cells that Icarus does not know
yosys simplemap t:\$bwmux
yosys opt -keepdc -purge

# Write parallel cases as mux trees and clock enables as muxes on the flop
# input, because Icarus takes the default of a casez function and skips an if
# whose condition is x. A ?: with an x select keeps the x.
yosys pmuxtree
yosys dffunmap
yosys opt_clean -purge
yosys check -assert

yosys write_verilog -noattr $out_file
yosys log -stdout "gls: word-level netlist in $out_file"
