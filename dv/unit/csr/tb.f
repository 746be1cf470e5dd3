rtl/ddb_pkg.sv
rtl/ddb_csr.sv
rtl/ddb_timeout.sv
dv/unit/csr/tb_csr.sv
