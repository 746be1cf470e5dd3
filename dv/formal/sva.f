dv/formal/ddb_formal_engine_shadow.sv
dv/formal/ddb_engine_sva.sv
dv/formal/ddb_engine_bind.sv
