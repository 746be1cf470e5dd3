module ddb_link_pair
  import ddb_pkg::*;
#(
    localparam int unsigned PAIR = 2
) (
    input  logic                                clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                route_i,
    input  link_cfg_t    [PAIR-1:0]             cfg_i,
    input  link_timing_t                        timing_i,
    input  logic         [PAIR-1:0]             retrain_i,
    input  logic         [PAIR-1:0]             tx_valid_i,
    // one message for the routed port
    input  msg_t                                tx_msg_i,
    output logic         [PAIR-1:0]             tx_ready_o,
    output logic         [PAIR-1:0][SLOT_W-1:0] tx_free_o,
    // for the routed port; the port off the route sends no sequenced flit
    input  logic                                null_hold_i,
    output logic         [PAIR-1:0]             rx_valid_o,
    output logic         [PAIR-1:0]             rx_early_o,
    // the head of the shared receive store, for whichever port is valid
    output msg_t                                rx_msg_o,
    input  logic         [PAIR-1:0]             rx_pop_i,
    output logic         [PAIR-1:0]             rx_commit_o,
    output link_status_t [PAIR-1:0]             status_o,
    output logic         [PAIR-1:0]             down_o,
    output logic         [PAIR-1:0][ PHY_W-1:0] phy_tx_data_o,
    output logic         [PAIR-1:0]             phy_tx_valid_o,
    input  logic         [PAIR-1:0]             phy_tx_ready_i,
    input  logic         [PAIR-1:0][ PHY_W-1:0] phy_rx_data_i,
    input  logic         [PAIR-1:0]             phy_rx_valid_i,
    input  logic         [PAIR-1:0]             phy_link_up_i
);

  `include "ddb_assert.svh"

  localparam int unsigned BODY_BEATS = FLIT_BEATS - 1;
  localparam int unsigned REPLAY_INDEX_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned RX_INDEX_W = $clog2(RX_DEPTH);

  // a route change retrains both ports, which keeps every flit and acknowledgment from before the
  // change out of the new route
  // the port that loses the route keeps it for the cycle of the change, and its retrain discards
  // what it takes in that cycle
  logic route_q;
  logic change;
  logic [PAIR-1:0] routed;
  logic [PAIR-1:0] gained_d, gained_q;
  logic [PAIR-1:0] rx_down;

  assign change   = route_i != route_q;
  assign routed   = route_q ? 2'b10 : 2'b01;
  assign gained_d = change ? (route_i ? 2'b10 : 2'b01) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q  <= 1'b0;
      gained_q <= '0;
    end else begin
      route_q  <= route_i;
      gained_q <= gained_d;
    end
  end

  // the port that gains the route held no sequenced flit, and its retrain is not a link loss
  assign down_o = rx_down & ~gained_q;

  logic [PAIR-1:0] rx_valid;
  logic [PAIR-1:0] rx_early;
  logic [PAIR-1:0] rx_commit;

  // the hub already uses the new route in the cycle of the change, and a claim decided in that
  // cycle lapses because the retrain discards its flit
  assign rx_valid_o  = change ? '0 : rx_valid;
  assign rx_early_o  = change ? '0 : rx_early;
  assign rx_commit_o = change ? '0 : rx_commit;

  link_state_e [PAIR-1:0] state;
  logic [PAIR-1:0] active;
  logic [PAIR-1:0] activate;
  logic [PAIR-1:0] aligned;
  logic [PAIR-1:0] seen_aligned;
  logic [PAIR-1:0] session;
  logic [PAIR-1:0] peer_session;
  logic [PAIR-1:0] peer_up;
  logic [PAIR-1:0] retry_exceeded;
  logic [PAIR-1:0] peer_valid;
  logic [PAIR-1:0][SEQ_W-1:0] peer_ack;
  logic [PAIR-1:0][CREDIT_W-1:0] peer_credit;
  logic [PAIR-1:0] peer_nak;
  logic [PAIR-1:0][SEQ_W-1:0] local_ack;
  logic [PAIR-1:0][CREDIT_W-1:0] local_credit;
  logic [PAIR-1:0] ack_again;
  logic [PAIR-1:0] nak_request;
  logic [PAIR-1:0][LINK_COUNT_W-1:0] crc_errors;
  logic [PAIR-1:0][LINK_COUNT_W-1:0] replays;

  logic [PAIR-1:0][BODY_BEATS-1:0] replay_wr_lane;
  logic [PAIR-1:0][REPLAY_INDEX_W-1:0] replay_wr_index;
  logic [PAIR-1:0][REPLAY_DEPTH-1:0] replay_rd_row;
  msg_t replay_rd_msg;

  logic [PAIR-1:0][BODY_BEATS-1:0] receive_wr_lane;
  logic [PAIR-1:0][RX_INDEX_W-1:0] receive_wr_index;
  logic [PAIR-1:0][RX_DEPTH-1:0] receive_rd_row;

  for (genvar port = 0; port < PAIR; port++) begin : g_port
    ddb_link_rx u_rx (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .cfg_i           (cfg_i[port]),
        .timing_i        (timing_i),
        .retrain_i       (retrain_i[port] || change),
        .route_i         (routed[port]),
        .retry_exceeded_i(retry_exceeded[port]),
        .phy_rx_data_i   (phy_rx_data_i[port]),
        .phy_rx_valid_i  (phy_rx_valid_i[port]),
        .phy_link_up_i   (phy_link_up_i[port]),
        .store_wr_lane_o (receive_wr_lane[port]),
        .store_wr_index_o(receive_wr_index[port]),
        .store_rd_row_o  (receive_rd_row[port]),
        .rx_valid_o      (rx_valid[port]),
        .rx_early_o      (rx_early[port]),
        .rx_pop_i        (rx_pop_i[port]),
        .rx_commit_o     (rx_commit[port]),
        .state_o         (state[port]),
        .active_o        (active[port]),
        .activate_o      (activate[port]),
        .aligned_o       (aligned[port]),
        .seen_aligned_o  (seen_aligned[port]),
        .session_o       (session[port]),
        .peer_session_o  (peer_session[port]),
        .peer_up_o       (peer_up[port]),
        .down_o          (rx_down[port]),
        .peer_valid_o    (peer_valid[port]),
        .peer_ack_o      (peer_ack[port]),
        .peer_credit_o   (peer_credit[port]),
        .peer_nak_o      (peer_nak[port]),
        .local_ack_o     (local_ack[port]),
        .local_credit_o  (local_credit[port]),
        .ack_again_o     (ack_again[port]),
        .nak_request_o   (nak_request[port]),
        .crc_errors_o    (crc_errors[port])
    );

    ddb_link_tx u_tx (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .timing_i        (timing_i),
        .active_i        (active[port]),
        .activate_i      (activate[port]),
        .route_i         (routed[port]),
        .link_up_i       (phy_link_up_i[port]),
        .aligned_i       (aligned[port]),
        .seen_aligned_i  (seen_aligned[port]),
        .session_i       (session[port]),
        .peer_session_i  (peer_session[port]),
        .peer_up_i       (peer_up[port]),
        .tx_valid_i      (tx_valid_i[port]),
        .tx_ready_o      (tx_ready_o[port]),
        .null_hold_i     (null_hold_i),
        .tx_free_o       (tx_free_o[port]),
        .store_wr_lane_o (replay_wr_lane[port]),
        .store_wr_index_o(replay_wr_index[port]),
        .store_rd_row_o  (replay_rd_row[port]),
        .store_rd_msg_i  (replay_rd_msg),
        .peer_valid_i    (peer_valid[port]),
        .peer_ack_i      (peer_ack[port]),
        .peer_credit_i   (peer_credit[port]),
        .peer_nak_i      (peer_nak[port]),
        .local_ack_i     (local_ack[port]),
        .local_credit_i  (local_credit[port]),
        .ack_again_i     (ack_again[port]),
        .nak_request_i   (nak_request[port]),
        .retry_exceeded_o(retry_exceeded[port]),
        .replays_o       (replays[port]),
        .phy_tx_data_o   (phy_tx_data_o[port]),
        .phy_tx_valid_o  (phy_tx_valid_o[port]),
        .phy_tx_ready_i  (phy_tx_ready_i[port])
    );

    always_comb begin
      status_o[port] = '0;
      status_o[port].state = state[port];
      status_o[port].aligned = aligned[port];
      status_o[port].link_up = phy_link_up_i[port];
      status_o[port].held = cfg_i[port].hold_down;
      status_o[port].crc_errors = crc_errors[port];
      status_o[port].replays = replays[port];
    end
  end

  // shared stores, driven by the routed port
  ddb_link_store #(
      .DEPTH     (REPLAY_DEPTH),
      .BEAT_WRITE(1'b0)
  ) u_replay_store (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_lane_i (replay_wr_lane[route_q]),
      .wr_index_i(replay_wr_index[route_q]),
      .wr_msg_i  (tx_msg_i),
      .rd_row_i  (replay_rd_row[route_q]),
      .rd_msg_o  (replay_rd_msg)
  );

  ddb_link_store #(
      .DEPTH     (RX_DEPTH),
      .BEAT_WRITE(1'b1)
  ) u_receive_store (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_lane_i (receive_wr_lane[route_q]),
      .wr_index_i(receive_wr_index[route_q]),
      .wr_msg_i  (flit_beat_msg(phy_rx_data_i[route_q])),
      .rd_row_i  (receive_rd_row[route_q]),
      .rd_msg_o  (rx_msg_o)
  );

  // only the routed port touches the stores, and the other one delivers nothing
  for (genvar port = 0; port < PAIR; port++) begin : g_check
    `DDB_ASSERT(pair_replay_writes_routed, !routed[port] |-> (replay_wr_lane[port] == '0))
    `DDB_ASSERT(pair_receive_writes_routed, !routed[port] |-> (receive_wr_lane[port] == '0))
    `DDB_ASSERT(pair_unrouted_quiet, !routed[port] |-> !rx_valid_o[port] && (tx_free_o[port] == '0))
    `DDB_ASSERT(pair_no_delivery_off_route, rx_valid_o[port] |-> (route_i == port[0]))
    `DDB_ASSERT(pair_no_commit_off_route, rx_commit_o[port] |-> (route_i == port[0]))
    `DDB_ASSERT(pair_unrouted_accepts, !routed[port] |-> tx_ready_o[port])
    `DDB_ASSERT(pair_unrouted_owes_no_nak, !routed[port] |-> !nak_request[port])
  end

  `DDB_ASSERT(pair_change_retrains, change |=> (state == {LINK_DOWN, LINK_DOWN}))
  `DDB_ASSERT(pair_tx_handshake_known, (|tx_valid_i) |-> !$isunknown(tx_msg_i))
  `DDB_ASSERT(pair_commit_sequenced,
              (|rx_commit_o) |-> (rx_msg_o.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT}))
  `DDB_ASSERT(pair_rx_msg_known, (|rx_valid_o) |-> !$isunknown(rx_msg_o))
  `DDB_ASSERT(pair_phy_rx_known, phy_rx_valid_i[route_i] |-> !$isunknown(phy_rx_data_i[route_i]))

endmodule
