rtl/ddb_pkg.sv
rtl/ddb_fp32_add.sv
rtl/ddb_fold_seq.sv
dv/unit/fold/tb_fold.sv
