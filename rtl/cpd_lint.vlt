`verilator_config

// package constants serve every unit and both builds, so a build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/cpd_pkg.sv"

// the reset appears in assertion disable conditions as well as in the flop sensitivity lists
lint_off -rule SYNCASYNCNET
