+incdir+dv/unit/engine
rtl/ddb_pkg.sv
rtl/ddb_reset_sync.sv
rtl/ddb_sram_sp.sv
rtl/ddb_clock_gate.sv
rtl/ddb_combine_alu.sv
rtl/ddb_port_map.sv
rtl/ddb_engine_update.sv
rtl/ddb_group_engine.sv
rtl/ddb_event_sched.sv
dv/unit/engine/engine_tb_pkg.sv
dv/unit/engine/tb_engine.sv
dv/formal/ddb_formal_engine_shadow.sv
dv/formal/ddb_engine_sva.sv
dv/formal/ddb_engine_bind.sv
