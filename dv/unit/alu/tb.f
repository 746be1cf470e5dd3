rtl/ddb_pkg.sv
rtl/ddb_combine_alu.sv
rtl/ddb_fp32_add.sv
dv/unit/alu/tb_alu.sv
