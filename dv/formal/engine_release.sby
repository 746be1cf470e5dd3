[options]
mode bmc
depth 21

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL -D DDB_FORMAL_RELEASE ddb_pkg.sv ddb_sram_sp.sv ddb_port_map.sv ddb_combine_alu.sv ddb_engine_update.sv ddb_group_engine.sv ddb_event_sched.sv ddb_formal_engine_shadow.sv ddb_formal_engine.sv --top ddb_formal_engine
prep -top ddb_formal_engine
flatten
async2sync
chformal -lower
sim -clock clk_i -n 33 -w

[files]
rtl/ddb_assert.svh
rtl/ddb_pkg.sv
rtl/ddb_sram_sp.sv
rtl/ddb_port_map.sv
rtl/ddb_combine_alu.sv
rtl/ddb_engine_update.sv
rtl/ddb_group_engine.sv
rtl/ddb_event_sched.sv
dv/formal/ddb_formal_engine_shadow.sv
dv/formal/ddb_formal_engine.sv
