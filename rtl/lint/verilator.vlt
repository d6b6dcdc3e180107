`verilator_config

// Package constants serve every build; a build need not use all of them
lint_off -rule UNUSEDPARAM -file "*/emb_pkg.sv"

// Assertions are disabled by the asynchronous reset that also clears the flops
lint_off -rule SYNCASYNCNET
