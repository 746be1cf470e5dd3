rtl/ddb_pkg.sv
rtl/ddb_timeout.sv
rtl/ddb_port_map.sv
rtl/ddb_failover.sv
dv/unit/failover/tb_failover.sv
