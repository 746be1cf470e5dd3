[tasks]
once
release
stale
kill
cover

[options]
once: mode bmc
once: depth 28
release: mode bmc
release: depth 21
stale: mode prove
kill: mode prove
cover: mode cover
cover: depth 24

[engines]
once: abc bmc3
release: abc bmc3
stale: abc pdr
kill: abc pdr
cover: smtbmc yices

[script]
once: read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL -D DDB_FORMAL_ONCE ddb_pkg.sv ddb_sram_sp.sv ddb_formal_engine_gate.sv ddb_port_map.sv ddb_combine_alu.sv ddb_engine_update.sv ddb_group_engine.sv ddb_event_sched.sv ddb_formal_engine_shadow.sv ddb_formal_engine.sv --top ddb_formal_engine
release: read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL -D DDB_FORMAL_RELEASE ddb_pkg.sv ddb_sram_sp.sv ddb_formal_engine_gate.sv ddb_port_map.sv ddb_combine_alu.sv ddb_engine_update.sv ddb_group_engine.sv ddb_event_sched.sv ddb_formal_engine_shadow.sv ddb_formal_engine.sv --top ddb_formal_engine
stale: read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL -D DDB_FORMAL_STALE ddb_pkg.sv ddb_sram_sp.sv ddb_formal_engine_gate.sv ddb_port_map.sv ddb_combine_alu.sv ddb_engine_update.sv ddb_group_engine.sv ddb_event_sched.sv ddb_formal_engine_shadow.sv ddb_formal_engine.sv --top ddb_formal_engine
kill: read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL -D DDB_FORMAL_KILL ddb_pkg.sv ddb_sram_sp.sv ddb_formal_engine_gate.sv ddb_port_map.sv ddb_combine_alu.sv ddb_engine_update.sv ddb_group_engine.sv ddb_event_sched.sv ddb_formal_engine_shadow.sv ddb_formal_engine.sv --top ddb_formal_engine
cover: read_slang -D SYNTHESIS -D DDB_SIZE_FORMAL ddb_pkg.sv ddb_sram_sp.sv ddb_formal_engine_gate.sv ddb_port_map.sv ddb_combine_alu.sv ddb_engine_update.sv ddb_group_engine.sv ddb_event_sched.sv ddb_formal_engine_shadow.sv ddb_formal_engine.sv --top ddb_formal_engine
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
dv/formal/ddb_formal_engine_gate.sv
dv/formal/ddb_formal_engine_shadow.sv
dv/formal/ddb_formal_engine.sv
