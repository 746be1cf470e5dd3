rtl/ddb_pkg.sv
rtl/ddb_crc32.sv
rtl/ddb_link_store.sv
rtl/ddb_link_tx.sv
rtl/ddb_link_rx.sv
rtl/ddb_link.sv
rtl/ddb_link_pair.sv
dv/unit/link/tb_link_phy.sv
dv/unit/link/tb_link.sv
dv/formal/ddb_link_sva.sv
dv/unit/link/tb_link_binds.sv
