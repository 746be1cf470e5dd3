bind ddb_group_engine ddb_engine_cover u_engine_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .ev_i           (ev_i),
  .s1_valid_i     (s1_valid_q),
  .s1_forward_i   (s1_forward),
  .s2_valid_i     (s2_valid_q),
  .s2_entry_i     (s2_entry_q),
  .s3_write_i     (s3_write_q),
  .s3_arrival_i   (s3_arr_q),
  .s3_timeout_i   (s3_timeout_q),
  .s3_entry_i     (s3_entry_q),
  .s3_epoch_i     (s3_epoch_q),
  .s3_sense_i     (s3_sense_q),
  .tick_i         (tick_i),
  .arr_dec_valid_i(arr_dec_valid_o),
  .arr_dec_i      (arr_dec_o)
);

bind ddb_link_rx ddb_link_rx_cover u_link_rx_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .peer_valid_i(peer_valid_o),
  .activate_i  (activate_o),
  .ack_again_i (ack_again_o)
);

bind ddb_fp32_add ddb_fp32_add_cover u_fp32_add_cover (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .in_valid_i(in_valid_i),
  .a_i       (a_i),
  .b_i       (b_i)
);

bind ddb_hub ddb_quiesce_cover u_quiesce_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .cfg_awvalid_i(cfg_awvalid_i),
  .cfg_awready_i(cfg_awready_o),
  .cfg_awaddr_i (cfg_awaddr_i),
  .cfg_wvalid_i (cfg_wvalid_i),
  .cfg_wready_i (cfg_wready_o),
  .cfg_wdata_i  (cfg_wdata_i),
  .cfg_bvalid_i (cfg_bvalid_o),
  .cfg_bready_i (cfg_bready_i),
  .cfg_bresp_i  (cfg_bresp_o),
  .cfg_arvalid_i(cfg_arvalid_i),
  .cfg_arready_i(cfg_arready_o),
  .cfg_araddr_i (cfg_araddr_i),
  .cfg_rvalid_i (cfg_rvalid_o),
  .cfg_rready_i (cfg_rready_i),
  .cfg_rdata_i  (cfg_rdata_o)
);
