dv/coverage/ddb_engine_cover.sv
dv/coverage/ddb_link_rx_cover.sv
dv/coverage/ddb_fp32_add_cover.sv
dv/coverage/ddb_quiesce_cover.sv
dv/coverage/ddb_cover_bind.sv
