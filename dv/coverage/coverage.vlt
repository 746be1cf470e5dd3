`verilator_config

// the testbench is not measured, only its cover properties are counted
coverage_off -file "dv/*"
