hierarchy -check -top ddb_hub
proc
# the clock gate's enable latch is the only intended latch
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u a:src=*ddb_clock_gate.sv* %d
flatten
opt_clean
check -assert -noinit
