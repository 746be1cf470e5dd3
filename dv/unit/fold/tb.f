rtl/ddb_pkg.sv
rtl/ddb_clock_gate.sv
rtl/ddb_regfile.sv
rtl/ddb_result_table.sv
rtl/ddb_fp32_add.sv
rtl/ddb_fold_top.sv
rtl/ddb_fold_seq.sv
dv/unit/fold/tb_fold.sv
