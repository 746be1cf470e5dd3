`verilator_config
// package constants are shared by every unit and each build uses a different subset
lint_off -rule UNUSEDPARAM -file "*/ddb_pkg.sv"
// the assertion macros sample rst_ni in disable iff, while the flops use it asynchronously
lint_off -rule SYNCASYNCNET
