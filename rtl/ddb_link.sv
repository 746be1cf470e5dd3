module ddb_link
  import ddb_pkg::*;
(
    input  logic                      clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  link_cfg_t                 cfg_i,
    input  link_timing_t              timing_i,
    input  logic                      retrain_i,
    input  logic                      tx_valid_i,
    input  msg_t                      tx_msg_i,
    output logic                      tx_ready_o,
    output logic         [SLOT_W-1:0] tx_free_o,
    input  logic                      null_hold_i,
    output logic                      rx_valid_o,
    output logic                      rx_early_o,
    output msg_t                      rx_msg_o,
    input  logic                      rx_pop_i,
    output logic                      rx_commit_o,
    output link_status_t              status_o,
    output logic                      down_o,
    output logic         [ PHY_W-1:0] phy_tx_data_o,
    output logic                      phy_tx_valid_o,
    input  logic                      phy_tx_ready_i,
    input  logic         [ PHY_W-1:0] phy_rx_data_i,
    input  logic                      phy_rx_valid_i,
    input  logic                      phy_link_up_i
);

  `include "ddb_assert.svh"

  localparam int unsigned BODY_BEATS = FLIT_BEATS - 1;
  localparam int unsigned REPLAY_INDEX_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned RX_INDEX_W = $clog2(RX_DEPTH);

  link_state_e state;
  logic active;
  logic activate;
  logic aligned;
  logic seen_aligned;
  logic session;
  logic peer_session;
  logic peer_up;
  logic retry_exceeded;
  logic peer_valid;
  logic [SEQ_W-1:0] peer_ack;
  logic [CREDIT_W-1:0] peer_credit;
  logic peer_nak;
  logic [SEQ_W-1:0] local_ack;
  logic [CREDIT_W-1:0] local_credit;
  logic ack_again;
  logic nak_request;
  logic [LINK_COUNT_W-1:0] crc_errors;
  logic [LINK_COUNT_W-1:0] replays;

  logic [BODY_BEATS-1:0] replay_wr_lane;
  logic [REPLAY_INDEX_W-1:0] replay_wr_index;
  logic [REPLAY_DEPTH-1:0] replay_rd_row;
  msg_t replay_rd_msg;

  logic [BODY_BEATS-1:0] receive_wr_lane;
  logic [RX_INDEX_W-1:0] receive_wr_index;
  logic [RX_DEPTH-1:0] receive_rd_row;

  ddb_link_rx u_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .timing_i        (timing_i),
      .retrain_i       (retrain_i),
      .route_i         (1'b1),
      .retry_exceeded_i(retry_exceeded),
      .phy_rx_data_i   (phy_rx_data_i),
      .phy_rx_valid_i  (phy_rx_valid_i),
      .phy_link_up_i   (phy_link_up_i),
      .store_wr_lane_o (receive_wr_lane),
      .store_wr_index_o(receive_wr_index),
      .store_rd_row_o  (receive_rd_row),
      .rx_valid_o      (rx_valid_o),
      .rx_early_o      (rx_early_o),
      .rx_pop_i        (rx_pop_i),
      .rx_commit_o     (rx_commit_o),
      .state_o         (state),
      .active_o        (active),
      .activate_o      (activate),
      .aligned_o       (aligned),
      .seen_aligned_o  (seen_aligned),
      .session_o       (session),
      .peer_session_o  (peer_session),
      .peer_up_o       (peer_up),
      .down_o          (down_o),
      .peer_valid_o    (peer_valid),
      .peer_ack_o      (peer_ack),
      .peer_credit_o   (peer_credit),
      .peer_nak_o      (peer_nak),
      .local_ack_o     (local_ack),
      .local_credit_o  (local_credit),
      .ack_again_o     (ack_again),
      .nak_request_o   (nak_request),
      .crc_errors_o    (crc_errors)
  );

  ddb_link_tx u_tx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_i        (timing_i),
      .active_i        (active),
      .activate_i      (activate),
      .route_i         (1'b1),
      .link_up_i       (phy_link_up_i),
      .aligned_i       (aligned),
      .seen_aligned_i  (seen_aligned),
      .session_i       (session),
      .peer_session_i  (peer_session),
      .peer_up_i       (peer_up),
      .tx_valid_i      (tx_valid_i),
      .tx_ready_o      (tx_ready_o),
      .null_hold_i     (null_hold_i),
      .tx_free_o       (tx_free_o),
      .store_wr_lane_o (replay_wr_lane),
      .store_wr_index_o(replay_wr_index),
      .store_rd_row_o  (replay_rd_row),
      .store_rd_msg_i  (replay_rd_msg),
      .peer_valid_i    (peer_valid),
      .peer_ack_i      (peer_ack),
      .peer_credit_i   (peer_credit),
      .peer_nak_i      (peer_nak),
      .local_ack_i     (local_ack),
      .local_credit_i  (local_credit),
      .ack_again_i     (ack_again),
      .nak_request_i   (nak_request),
      .retry_exceeded_o(retry_exceeded),
      .replays_o       (replays),
      .phy_tx_data_o   (phy_tx_data_o),
      .phy_tx_valid_o  (phy_tx_valid_o),
      .phy_tx_ready_i  (phy_tx_ready_i)
  );

  ddb_link_store #(
      .DEPTH     (REPLAY_DEPTH),
      .BEAT_WRITE(1'b0)
  ) u_replay_store (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_lane_i (replay_wr_lane),
      .wr_index_i(replay_wr_index),
      .wr_msg_i  (tx_msg_i),
      .rd_row_i  (replay_rd_row),
      .rd_msg_o  (replay_rd_msg)
  );

  ddb_link_store #(
      .DEPTH     (RX_DEPTH),
      .BEAT_WRITE(1'b1)
  ) u_receive_store (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_lane_i (receive_wr_lane),
      .wr_index_i(receive_wr_index),
      .wr_msg_i  (flit_beat_msg(phy_rx_data_i)),
      .rd_row_i  (receive_rd_row),
      .rd_msg_o  (rx_msg_o)
  );

  always_comb begin
    status_o = '0;
    status_o.state = state;
    status_o.aligned = aligned;
    status_o.link_up = phy_link_up_i;
    status_o.held = cfg_i.hold_down;
    status_o.crc_errors = crc_errors;
    status_o.replays = replays;
  end

  `DDB_ASSERT(link_tx_handshake_known, tx_valid_i |-> !$isunknown(tx_msg_i))
  `DDB_ASSERT(link_free_only_active, (state != LINK_ACTIVE) |-> (tx_free_o == '0) && tx_ready_o)
  `DDB_ASSERT(link_rx_quiet_unless_active, (state != LINK_ACTIVE) |-> !rx_valid_o)
  `DDB_ASSERT(link_early_is_valid, rx_early_o |-> rx_valid_o)
  `DDB_ASSERT(link_commit_sequenced,
              rx_commit_o |-> (rx_msg_o.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT}))
  `DDB_ASSERT(link_rx_msg_known, rx_valid_o |-> !$isunknown(rx_msg_o))
  `DDB_ASSERT(link_phy_rx_known, phy_rx_valid_i |-> !$isunknown(phy_rx_data_i))

endmodule
