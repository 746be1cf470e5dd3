rtl/ddb_pkg.sv
rtl/ddb_clock_gate.sv
rtl/ddb_regfile.sv
rtl/ddb_result_table.sv
dv/unit/table/tb_table.sv
