module ddb_link_rx
  import ddb_pkg::*;
#(
    localparam int unsigned BODY_BEATS = FLIT_BEATS - 1,
    localparam int unsigned INDEX_W = $clog2(RX_DEPTH)
) (
    input  logic                            clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  link_cfg_t                       cfg_i,
    // the transmitter owns the replay and keep-alive fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_timing_t                    timing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           retrain_i,
    input  logic                           route_i,
    input  logic                           retry_exceeded_i,
    input  logic        [       PHY_W-1:0] phy_rx_data_i,
    input  logic                           phy_rx_valid_i,
    input  logic                           phy_link_up_i,
    output logic        [  BODY_BEATS-1:0] store_wr_lane_o,
    output logic        [     INDEX_W-1:0] store_wr_index_o,
    output logic        [    RX_DEPTH-1:0] store_rd_row_o,
    output logic                           rx_valid_o,
    output logic                           rx_early_o,
    input  logic                           rx_pop_i,
    output logic                           rx_commit_o,
    output link_state_e                    state_o,
    output logic                           active_o,
    output logic                           activate_o,
    output logic                           aligned_o,
    output logic                           seen_aligned_o,
    output logic                           session_o,
    output logic                           peer_session_o,
    output logic                           peer_up_o,
    output logic                           down_o,
    output logic                           peer_valid_o,
    output logic        [       SEQ_W-1:0] peer_ack_o,
    output logic        [    CREDIT_W-1:0] peer_credit_o,
    output logic                           peer_nak_o,
    output logic        [       SEQ_W-1:0] local_ack_o,
    output logic        [    CREDIT_W-1:0] local_credit_o,
    output logic                           ack_again_o,
    output logic                           nak_request_o,
    output logic        [LINK_COUNT_W-1:0] crc_errors_o
);

  `include "ddb_assert.svh"

  localparam int unsigned BEAT_W = $clog2(FLIT_BEATS);
  localparam int unsigned RUN_W = 4;
  localparam logic [RUN_W-1:0] ALIGN_RUN = RUN_W'(8);
  localparam int unsigned MISS_W = 2;
  localparam logic [BEAT_W-1:0] BEAT_HEADER = BEAT_W'(FLIT_HEADER_BEAT);
  localparam logic [BEAT_W-1:0] BEAT_MID = BEAT_W'(FLIT_MID_BEAT);
  localparam logic [BEAT_W-1:0] BEAT_TAIL = BEAT_W'(FLIT_TAIL_BEAT);
  localparam logic [BEAT_W-1:0] BEAT_CRC = BEAT_W'(FLIT_CRC_BEAT);
  localparam logic [SEQ_W-1:0] DUPLICATE_FROM = SEQ_W'(REPLAY_DEPTH);
  localparam int unsigned LAG_W = $clog2(RX_EARLY_LAG + 1);

  link_state_e state_d, state_q;
  logic [BEAT_W-1:0] position_d, position_q;
  logic marker_d, marker_q;
  logic room_d, room_q;
  logic [TRAIN_FLAGS-1:0] flags_d, flags_q;
  flit_type_e ftype_d, ftype_q;
  logic sequenced_d, sequenced_q;
  logic in_order_d, in_order_q;
  logic duplicate_d, duplicate_q;
  logic [SEQ_W-1:0] seq_d, seq_q;
  logic [SEQ_W-1:0] ack_d, ack_q;
  logic [CREDIT_W-1:0] credit_d, credit_q;
  logic early_d, early_q;
  logic [LAG_W-1:0] claim_d, claim_q;
  logic claim_live_d, claim_live_q;
  logic [RUN_W-1:0] run_d, run_q;
  logic [MISS_W-1:0] miss_d, miss_q;
  logic aligned_d, aligned_q;
  logic seen_d, seen_q;
  logic session_q;
  logic peer_session_d, peer_session_q;
  logic peer_up_d, peer_up_q;
  logic [SEQ_W-1:0] write_d, write_q;
  logic [SEQ_W-1:0] read_d, read_q;
  logic [RX_DEPTH-1:0] read_row_d, read_row_q;
  logic nak_pending_d, nak_pending_q;
  logic [LINK_TIMER_W-1:0] idle_d, idle_q;
  logic [LINK_COUNT_W-1:0] crc_errors_d, crc_errors_q;
  logic down_d, down_q;

  logic active;
  logic receiving;
  logic hunting;
  logic is_marker;
  logic beat;
  logic [BEAT_W-1:0] position;
  logic [SEQ_W-1:0] count;
  logic full;

  assign active = state_q == LINK_ACTIVE;
  assign receiving = state_q != LINK_DOWN;
  assign hunting = !aligned_q && !active;
  assign is_marker = phy_rx_data_i == TRAIN_MARKER;
  assign beat = receiving && phy_rx_valid_i;
  assign position = (beat && hunting && is_marker) ? BEAT_HEADER : position_q;
  assign count = write_q - read_q;
  assign full = count == SEQ_W'(RX_DEPTH);

  // body beats go straight into the slot at the write pointer and are kept only if the flit is good
  logic [PHY_W-1:0] crc;
  // the store takes the fields from the beat itself
  /* verilator lint_off UNUSEDSIGNAL */
  flit_beat0_t header_beat;
  flit_beat2_t tail_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign header_beat = flit_beat0_t'(phy_rx_data_i);
  assign tail_beat   = flit_beat2_t'(phy_rx_data_i);

  always_comb begin
    store_wr_lane_o = '0;
    if (beat && route_i && (position != BEAT_CRC)) begin
      if (position == BEAT_HEADER) begin
        store_wr_lane_o[position] = !full;
      end else begin
        store_wr_lane_o[position] = room_q;
      end
    end
  end

  assign store_wr_index_o = write_q[INDEX_W-1:0];

  ddb_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat && (position != BEAT_CRC)),
      .start_i(beat && (position == BEAT_HEADER)),
      .data_i (phy_rx_data_i),
      .crc_o  (crc)
  );

  assign position_d = beat ? position + BEAT_W'(1) : position;
  assign marker_d = (beat && (position == BEAT_HEADER)) ? is_marker : marker_q;
  assign room_d = (beat && (position == BEAT_HEADER)) ? !full : room_q;
  assign flags_d = (beat && (position == BEAT_MID)) ? phy_rx_data_i[TRAIN_FLAGS-1:0] : flags_q;

  // type and sequence number are checked on the header beat, ack and credit taken from the tail
  logic header_take;
  logic [SEQ_W-1:0] seq_distance;

  assign header_take = beat && (position == BEAT_HEADER);
  assign seq_distance = header_beat.seq - write_q;

  assign ftype_d = header_take ? header_beat.ftype : ftype_q;
  assign seq_d = header_take ? header_beat.seq : seq_q;
  assign sequenced_d = header_take ? (header_beat.ftype inside {FLIT_ARRIVE, FLIT_RELEASE,
                                                                 FLIT_ABORT}) : sequenced_q;
  assign in_order_d = header_take ? (seq_distance == '0) : in_order_q;
  assign duplicate_d = header_take ? (seq_distance >= DUPLICATE_FROM) : duplicate_q;
  assign ack_d = (beat && (position == BEAT_TAIL)) ? tail_beat.ack : ack_q;
  assign credit_d = (beat && (position == BEAT_TAIL)) ? tail_beat.credit : credit_q;

  // flit decode on the crc beat
  logic flit_end;
  logic resync;
  logic good;
  logic good_train;
  logic train_both;
  logic sequenced;
  logic in_order;
  logic duplicate;

  assign flit_end = beat && (position == BEAT_CRC);
  assign resync = beat && hunting && is_marker && (position_q != BEAT_HEADER);
  assign good = flit_end && (crc == phy_rx_data_i) && (ftype_q <= FLIT_ABORT);
  assign good_train = good && (ftype_q == FLIT_TRAIN) && marker_q;
  assign train_both = flags_q[TRAIN_ALIGNED] && flags_q[TRAIN_SEEN_ALIGNED];
  assign sequenced = sequenced_q;
  assign in_order = in_order_q;
  assign duplicate = duplicate_q;

  // bring-up
  logic good_other;
  logic echoed;
  logic straggler;
  logic hold;
  logic activate;
  logic [RUN_W-1:0] run_next;

  assign good_other = good && (ftype_q != FLIT_TRAIN);
  assign echoed = flags_q[TRAIN_ECHO] == session_q;
  // the far end keeps sending this TRAIN until it hears a NULL or NAK of ours
  assign straggler = good_train && train_both && echoed;
  assign run_next = (run_q == ALIGN_RUN) ? run_q : run_q + RUN_W'(1);
  // a hold wins over activation, because the state goes down and a flit committed in that
  // cycle would leave an entry in the buffer of a link that is down
  assign hold = !phy_link_up_i || !cfg_i.enable || cfg_i.hold_down || retrain_i;
  // a sequenced flit never brings the port up, and a NULL or NAK does only if it echoes this
  // session, because flits of an abandoned bring-up can still be on the wire
  assign activate = (state_q == LINK_TRAIN) && !hold &&
      ((straggler && (aligned_q || (run_next == ALIGN_RUN))) ||
       (good_other && !sequenced && echoed && aligned_q && seen_q));

  // once aligned, only a run of bad flits restarts the search, so that corruption alone does
  // not undo training
  always_comb begin
    run_d = run_q;
    miss_d = miss_q;
    aligned_d = aligned_q;
    seen_d = seen_q;
    peer_session_d = peer_session_q;
    if (state_q == LINK_TRAIN) begin
      if (resync || (flit_end && !good_train && !good_other)) begin
        run_d  = '0;
        miss_d = miss_q + MISS_W'(1);
        if (miss_q == '1) begin
          aligned_d = 1'b0;
        end
      end else if (good_train) begin
        run_d = run_next;
        miss_d = '0;
        aligned_d = aligned_q || (run_next == ALIGN_RUN);
        seen_d = flags_q[TRAIN_ALIGNED];
        if (flags_q[TRAIN_ALIGNED]) begin
          peer_session_d = flags_q[TRAIN_SESSION];
        end
      end else if (good_other && !aligned_q) begin
        run_d = '0;
      end
    end
  end

  // sequenced traffic
  logic handle;
  logic commit;
  logic dropped;
  logic pop;

  assign handle = active || activate;
  assign commit = handle && good_other && sequenced && in_order && room_q && route_i;
  // a port off the route takes no sequenced flit and owes no NAK or acknowledgment for one
  assign dropped = handle && route_i && flit_end &&
      (!good || (good_other && sequenced && !commit && !duplicate));
  assign pop = rx_pop_i && rx_valid_o;

  // early heads: a flit whose header beat is in, offered while the store is empty
  logic claim;
  logic claiming;
  logic decide;
  logic early_commit;
  logic remove;

  assign claiming = claim_q != '0;
  assign decide = claim_q == LAG_W'(1);
  assign claim = pop && rx_early_o;
  assign early_commit = decide && claim_live_q && active && route_i && (count != '0);
  assign remove = (pop && !rx_early_o) || early_commit;

  // a claimed flit is not offered early again, so after a lapse it comes back as an ordinary head
  assign early_d = (header_take && active && route_i && !full && sequenced_d && in_order_d) ||
      (early_q && !flit_end && !claim);
  assign claim_d = claim ? LAG_W'(RX_EARLY_LAG) : (claiming ? claim_q - LAG_W'(1) : claim_q);
  assign claim_live_d = claim || (claim_live_q && active && route_i);

  assign write_d = commit ? write_q + SEQ_W'(1) : write_q;
  assign read_d = remove ? read_q + SEQ_W'(1) : read_q;
  assign read_row_d = remove ? {read_row_q[RX_DEPTH-2:0], read_row_q[RX_DEPTH-1]} : read_row_q;
  assign nak_request_o = dropped && !nak_pending_q;
  assign nak_pending_d = commit ? 1'b0 : (nak_pending_q || dropped);

  assign peer_valid_o = handle && good_other;
  assign peer_ack_o = ack_q;
  assign peer_credit_o = credit_q;
  assign peer_nak_o = ftype_q == FLIT_NAK;
  assign local_ack_o = write_q - SEQ_W'(1);
  assign local_credit_o = read_q;
  assign ack_again_o = activate || (active && straggler) ||
      (handle && route_i && good_other && sequenced && duplicate);

  // link state
  logic idle_expired;
  logic peer_restart;
  logic fall;

  assign idle_expired = (timing_i.idle_down != '0) && (idle_q >= timing_i.idle_down);
  assign peer_restart = good_train && !straggler;
  assign fall = hold || retry_exceeded_i || peer_restart || idle_expired;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LINK_DOWN: begin
        if (!hold) begin
          state_d = LINK_TRAIN;
        end
      end
      LINK_TRAIN: begin
        if (hold) begin
          state_d = LINK_DOWN;
        end else if (activate) begin
          state_d = LINK_ACTIVE;
        end
      end
      default: begin
        if (fall) begin
          state_d = LINK_DOWN;
        end
      end
    endcase
  end

  assign down_d = active && fall;

  // sequenced flits wait until the far end is known to be active
  assign peer_up_d = (activate || active) && (peer_up_q || good_other);

  // the session bit changes at every fall, so the far end can tell this bring-up from the last
  logic session_next;

  assign session_next = ((state_q != LINK_DOWN) && (state_d == LINK_DOWN)) ? !session_q : session_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= 1'b0;
    end else begin
      session_q <= session_next;
    end
  end

  always_comb begin
    idle_d = '0;
    if (active && !good_other) begin
      idle_d = (idle_q == '1) ? idle_q : idle_q + LINK_TIMER_W'(1);
    end
  end

  assign crc_errors_d = (active && flit_end && !good && (crc_errors_q != '1)) ?
      crc_errors_q + LINK_COUNT_W'(1) : crc_errors_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LINK_DOWN;
      down_q <= 1'b0;
      crc_errors_q <= '0;
      marker_q <= 1'b0;
      room_q <= 1'b0;
      flags_q <= '0;
      ftype_q <= FLIT_NULL;
      seq_q <= '0;
      sequenced_q <= 1'b0;
      in_order_q <= 1'b0;
      duplicate_q <= 1'b0;
      ack_q <= '0;
      credit_q <= '0;
    end else begin
      state_q <= state_d;
      down_q <= down_d;
      crc_errors_q <= crc_errors_d;
      marker_q <= marker_d;
      room_q <= room_d;
      flags_q <= flags_d;
      ftype_q <= ftype_d;
      seq_q <= seq_d;
      sequenced_q <= sequenced_d;
      in_order_q <= in_order_d;
      duplicate_q <= duplicate_d;
      ack_q <= ack_d;
      credit_q <= credit_d;
    end
  end

  // everything the link knows is dropped while it is down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= BEAT_HEADER;
      run_q <= '0;
      miss_q <= '0;
      aligned_q <= 1'b0;
      seen_q <= 1'b0;
      peer_session_q <= 1'b0;
      peer_up_q <= 1'b0;
      write_q <= '0;
      read_q <= '0;
      read_row_q <= RX_DEPTH'(1);
      nak_pending_q <= 1'b0;
      idle_q <= '0;
      early_q <= 1'b0;
    end else if (state_q == LINK_DOWN || (state_q == LINK_ACTIVE && fall)) begin
      position_q <= BEAT_HEADER;
      run_q <= '0;
      miss_q <= '0;
      aligned_q <= 1'b0;
      seen_q <= 1'b0;
      peer_session_q <= 1'b0;
      peer_up_q <= 1'b0;
      write_q <= '0;
      read_q <= '0;
      read_row_q <= RX_DEPTH'(1);
      nak_pending_q <= 1'b0;
      idle_q <= '0;
      early_q <= 1'b0;
    end else begin
      position_q <= position_d;
      run_q <= run_d;
      miss_q <= miss_d;
      aligned_q <= aligned_d;
      seen_q <= seen_d;
      peer_session_q <= peer_session_d;
      peer_up_q <= peer_up_d;
      write_q <= write_d;
      read_q <= read_d;
      read_row_q <= read_row_d;
      nak_pending_q <= nak_pending_d;
      idle_q <= idle_d;
      early_q <= early_d;
    end
  end

  // a claim runs to its decision cycle whatever the link does, and a fall only spoils it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
      claim_live_q <= 1'b0;
    end else begin
      claim_q <= claim_d;
      claim_live_q <= claim_live_d;
    end
  end

  assign store_rd_row_o = read_row_q;
  assign rx_valid_o = active && route_i && !claiming && ((count != '0) || early_q);
  assign rx_early_o = rx_valid_o && (count == '0);
  assign rx_commit_o = early_commit;

  assign state_o = state_q;
  assign active_o = active;
  assign activate_o = activate;
  assign aligned_o = aligned_q;
  assign seen_aligned_o = seen_q;
  assign session_o = session_q;
  assign peer_session_o = peer_session_q;
  assign peer_up_o = peer_up_q;
  assign down_o = down_q;
  assign crc_errors_o = crc_errors_q;

  // receive buffer
  `DDB_ASSERT(rx_count_in_range, count <= SEQ_W'(RX_DEPTH))
  `DDB_ASSERT(rx_no_overflow, commit |-> !full)
  `DDB_ASSERT(rx_commit_consecutive, commit |-> (seq_q == write_q))
  `DDB_ASSERT(rx_read_row, read_row_q == (RX_DEPTH'(1) << read_q[INDEX_W-1:0]))
  `DDB_ASSERT(rx_pop_when_valid, rx_pop_i |-> rx_valid_o)
  `DDB_ASSERT(rx_empty_unless_active, !active |-> (count == '0))
  `DDB_ASSERT(rx_read_row_not_written,
              (rx_valid_o && !rx_early_o) |-> !(|store_wr_lane_o) ||
              (store_wr_index_o != read_q[INDEX_W-1:0]))

  // early heads and claims
  `DDB_ASSERT(rx_early_store_empty, rx_early_o |-> (count == '0) && (write_q == read_q))
  `DDB_ASSERT(rx_no_pop_while_claimed, claiming |-> !rx_pop_i)
  `DDB_ASSERT(rx_claim_decided_in_lag, claim |-> ##RX_EARLY_LAG decide)
  `DDB_ASSERT(rx_commit_in_decision_cycle, rx_commit_o |-> $past(claim, RX_EARLY_LAG))
  `DDB_ASSERT(rx_commit_has_head, rx_commit_o |-> (count != '0))
  `DDB_ASSERT(rx_commit_head_whole,
              rx_commit_o |-> !(|store_wr_lane_o) || (store_wr_index_o != read_q[INDEX_W-1:0]))

  // link state
  `DDB_ASSERT(rx_down_after_active, down_o |-> (state_q == LINK_DOWN) && $past(active))
  `DDB_ASSERT(rx_down_one_cycle, down_o |=> !down_o)
  `DDB_ASSERT(rx_active_needs_alignment, activate |-> aligned_d)
  `DDB_ASSERT(rx_active_on_own_session, activate |-> echoed && !sequenced)
  `DDB_ASSERT(rx_peer_up_only_active, peer_up_q |-> active)
  `DDB_ASSERT_KNOWN(rx_state_known, state_q)
  `DDB_ASSERT_KNOWN(rx_valid_known, rx_valid_o)

endmodule
