// early heads are not messages yet, and a commit delivers the claimed one
bind tb_link ddb_link_sva u_link_sva_ab (
  .clk_i     (clk),
  .tx_rst_ni (rst_n[0]),
  .rx_rst_ni (rst_n[1]),
  .tx_valid_i(tx_valid[0]),
  .tx_ready_i(tx_ready[0]),
  .tx_msg_i  (tx_msg[0]),
  .tx_state_i(status[0].state),
  .rx_valid_i((rx_valid[1] && !rx_early[1]) || rx_commit[1]),
  .rx_pop_i  ((rx_pop[1] && !rx_early[1]) || rx_commit[1]),
  .rx_msg_i  (rx_msg[1]),
  .rx_state_i(status[1].state)
);

bind tb_link ddb_link_sva u_link_sva_ba (
  .clk_i     (clk),
  .tx_rst_ni (rst_n[1]),
  .rx_rst_ni (rst_n[0]),
  .tx_valid_i(tx_valid[1]),
  .tx_ready_i(tx_ready[1]),
  .tx_msg_i  (tx_msg[1]),
  .tx_state_i(status[1].state),
  .rx_valid_i((rx_valid[0] && !rx_early[0]) || rx_commit[0]),
  .rx_pop_i  ((rx_pop[0] && !rx_early[0]) || rx_commit[0]),
  .rx_msg_i  (rx_msg[0]),
  .rx_state_i(status[0].state)
);
