rtl/ddb_pkg.sv
rtl/ddb_reset_sync.sv
rtl/ddb_sram_sp.sv
rtl/ddb_clock_gate.sv
rtl/ddb_regfile.sv
rtl/ddb_result_table.sv
rtl/ddb_crc32.sv
rtl/ddb_link_store.sv
rtl/ddb_link_tx.sv
rtl/ddb_link_rx.sv
rtl/ddb_link.sv
rtl/ddb_link_pair.sv
rtl/ddb_fp32_add.sv
rtl/ddb_combine_alu.sv
rtl/ddb_port_map.sv
rtl/ddb_engine_update.sv
rtl/ddb_group_engine.sv
rtl/ddb_event_sched.sv
rtl/ddb_fold_top.sv
rtl/ddb_fold_seq.sv
rtl/ddb_release_fanout.sv
rtl/ddb_member_regs.sv
rtl/ddb_arrival_port.sv
rtl/ddb_csr.sv
rtl/ddb_reconfig.sv
rtl/ddb_timeout.sv
rtl/ddb_failover.sv
rtl/ddb_hub.sv
