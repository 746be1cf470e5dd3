rtl/ddb_pkg.sv
rtl/ddb_clock_gate.sv
rtl/ddb_regfile.sv
rtl/ddb_result_table.sv
rtl/ddb_member_regs.sv
rtl/ddb_arrival_port.sv
rtl/ddb_release_fanout.sv
dv/unit/arrival/tb_arrival.sv
