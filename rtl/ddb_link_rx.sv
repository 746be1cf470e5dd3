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
    input  logic                            retrain_i,
    input  logic                            route_i,
    input  logic                            retry_exceeded_i,
    input  logic         [       PHY_W-1:0] phy_rx_data_i,
    input  logic                            phy_rx_valid_i,
    input  logic                            phy_link_up_i,
    output logic         [  BODY_BEATS-1:0] store_wr_lane_o,
    output logic         [     INDEX_W-1:0] store_wr_index_o,
    output msg_t                            store_wr_msg_o,
    output logic         [    RX_DEPTH-1:0] store_rd_row_o,
    input  msg_t                            store_rd_msg_i,
    output logic                            rx_valid_o,
    output msg_t                            rx_msg_o,
    input  logic                            rx_pop_i,
    output link_state_e                     state_o,
    output logic                            active_o,
    output logic                            activate_o,
    output logic                            aligned_o,
    output logic                            seen_aligned_o,
    output logic                            down_o,
    output logic                            peer_valid_o,
    output logic         [       SEQ_W-1:0] peer_ack_o,
    output logic         [    CREDIT_W-1:0] peer_credit_o,
    output logic                            peer_nak_o,
    output logic         [       SEQ_W-1:0] local_ack_o,
    output logic         [    CREDIT_W-1:0] local_credit_o,
    output logic                            ack_again_o,
    output logic                            nak_request_o,
    output logic         [LINK_COUNT_W-1:0] crc_errors_o
);

  `include "ddb_assert.svh"

  localparam int unsigned BEAT_W = $clog2(FLIT_BEATS);
  localparam int unsigned RUN_W = 4;
  localparam logic [RUN_W-1:0] ALIGN_RUN = RUN_W'(8);
  localparam int unsigned MISS_W = 2;
  localparam logic [BEAT_W-1:0] BEAT_LOW = BEAT_W'(0);
  localparam logic [BEAT_W-1:0] BEAT_HIGH = BEAT_W'(1);
  localparam logic [BEAT_W-1:0] BEAT_HEADER = BEAT_W'(2);
  localparam logic [BEAT_W-1:0] BEAT_CRC = BEAT_W'(FLIT_BEATS - 1);
  localparam logic [SEQ_W-1:0] DUPLICATE_FROM = SEQ_W'(REPLAY_DEPTH);

  link_state_e state_d, state_q;
  logic [BEAT_W-1:0] position_d, position_q;
  logic marker_d, marker_q;
  logic room_d, room_q;
  logic [1:0] flags_d, flags_q;
  flit_hdr_t header_d, header_q;
  logic [RUN_W-1:0] run_d, run_q;
  logic [MISS_W-1:0] miss_d, miss_q;
  logic aligned_d, aligned_q;
  logic seen_d, seen_q;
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
  assign position = (beat && hunting && is_marker) ? BEAT_LOW : position_q;
  assign count = write_q - read_q;
  assign full = count == SEQ_W'(RX_DEPTH);

  // body beats go straight into the slot at the write pointer and are kept only if the flit is good
  logic [PHY_W-1:0] crc;
  flit_hdr_t header_beat;

  assign header_beat = flit_hdr_t'(phy_rx_data_i);

  always_comb begin
    store_wr_lane_o = '0;
    if (beat && route_i && (position != BEAT_CRC)) begin
      if (position == BEAT_LOW) begin
        store_wr_lane_o[position] = !full;
      end else begin
        store_wr_lane_o[position] = room_q;
      end
    end
  end

  always_comb begin
    store_wr_msg_o = '0;
    store_wr_msg_o.operand = {phy_rx_data_i, phy_rx_data_i};
    store_wr_msg_o.ftype = header_beat.ftype;
    store_wr_msg_o.group = header_beat.group;
    store_wr_msg_o.sense = header_beat.sense;
    store_wr_msg_o.epoch = header_beat.epoch;
  end

  assign store_wr_index_o = write_q[INDEX_W-1:0];

  ddb_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat && (position != BEAT_CRC)),
      .start_i(beat && (position == BEAT_LOW)),
      .data_i (phy_rx_data_i),
      .crc_o  (crc)
  );

  assign position_d = beat ? position + BEAT_W'(1) : position;
  assign marker_d = (beat && (position == BEAT_LOW)) ? is_marker : marker_q;
  assign room_d = (beat && (position == BEAT_LOW)) ? !full : room_q;
  assign flags_d = (beat && (position == BEAT_HIGH)) ?
      {phy_rx_data_i[TRAIN_SEEN_ALIGNED], phy_rx_data_i[TRAIN_ALIGNED]} : flags_q;
  assign header_d = (beat && (position == BEAT_HEADER)) ? header_beat : header_q;

  // flit decode on the crc beat
  logic flit_end;
  logic resync;
  logic good;
  logic good_train;
  logic train_both;
  logic sequenced;
  logic [SEQ_W-1:0] seq_distance;
  logic in_order;
  logic duplicate;

  assign flit_end = beat && (position == BEAT_CRC);
  assign resync = beat && hunting && is_marker && (position_q != BEAT_LOW);
  assign good = flit_end && (crc == phy_rx_data_i) && (header_q.ftype <= FLIT_ABORT);
  assign good_train = good && (header_q.ftype == FLIT_TRAIN) && marker_q;
  assign train_both = flags_q == 2'b11;
  assign sequenced = (header_q.ftype == FLIT_ARRIVE) || (header_q.ftype == FLIT_RELEASE) ||
      (header_q.ftype == FLIT_ABORT);
  assign seq_distance = header_q.seq - write_q;
  assign in_order = seq_distance == '0;
  assign duplicate = seq_distance >= DUPLICATE_FROM;

  // bring-up
  logic good_other;
  logic hold;
  logic activate;
  logic [RUN_W-1:0] run_next;

  assign good_other = good && (header_q.ftype != FLIT_TRAIN);
  assign run_next = (run_q == ALIGN_RUN) ? run_q : run_q + RUN_W'(1);
  // a hold wins over activation, because the state goes down and a flit committed in that
  // cycle would leave an entry in the buffer of a link that is down
  assign hold = !phy_link_up_i || !cfg_i.enable || cfg_i.hold_down || retrain_i;
  assign activate = (state_q == LINK_TRAIN) && !hold &&
      ((good_train && train_both && (aligned_q || (run_next == ALIGN_RUN))) ||
       (good_other && aligned_q));

  // once aligned, only a run of bad flits restarts the search, so that corruption alone does
  // not undo training
  always_comb begin
    run_d = run_q;
    miss_d = miss_q;
    aligned_d = aligned_q;
    seen_d = seen_q;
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

  assign write_d = commit ? write_q + SEQ_W'(1) : write_q;
  assign read_d = pop ? read_q + SEQ_W'(1) : read_q;
  assign read_row_d = pop ? {read_row_q[RX_DEPTH-2:0], read_row_q[RX_DEPTH-1]} : read_row_q;
  assign nak_request_o = dropped && !nak_pending_q;
  assign nak_pending_d = commit ? 1'b0 : (nak_pending_q || dropped);

  assign peer_valid_o = handle && good_other;
  assign peer_ack_o = header_q.ack;
  assign peer_credit_o = header_q.credit;
  assign peer_nak_o = header_q.ftype == FLIT_NAK;
  assign local_ack_o = write_q - SEQ_W'(1);
  assign local_credit_o = read_q;
  assign ack_again_o = activate || (active && good_train && train_both) ||
      (handle && route_i && good_other && sequenced && duplicate);

  // link state
  logic idle_expired;
  logic peer_restart;
  logic fall;

  assign idle_expired = (timing_i.idle_down != '0) && (idle_q >= timing_i.idle_down);
  assign peer_restart = good_train && !train_both;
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
      header_q <= '0;
    end else begin
      state_q <= state_d;
      down_q <= down_d;
      crc_errors_q <= crc_errors_d;
      marker_q <= marker_d;
      room_q <= room_d;
      flags_q <= flags_d;
      header_q <= header_d;
    end
  end

  // everything the link knows is dropped while it is down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= BEAT_LOW;
      run_q <= '0;
      miss_q <= '0;
      aligned_q <= 1'b0;
      seen_q <= 1'b0;
      write_q <= '0;
      read_q <= '0;
      read_row_q <= RX_DEPTH'(1);
      nak_pending_q <= 1'b0;
      idle_q <= '0;
    end else if (state_q == LINK_DOWN || (state_q == LINK_ACTIVE && fall)) begin
      position_q <= BEAT_LOW;
      run_q <= '0;
      miss_q <= '0;
      aligned_q <= 1'b0;
      seen_q <= 1'b0;
      write_q <= '0;
      read_q <= '0;
      read_row_q <= RX_DEPTH'(1);
      nak_pending_q <= 1'b0;
      idle_q <= '0;
    end else begin
      position_q <= position_d;
      run_q <= run_d;
      miss_q <= miss_d;
      aligned_q <= aligned_d;
      seen_q <= seen_d;
      write_q <= write_d;
      read_q <= read_d;
      read_row_q <= read_row_d;
      nak_pending_q <= nak_pending_d;
      idle_q <= idle_d;
    end
  end

  assign store_rd_row_o = read_row_q;
  assign rx_valid_o = active && route_i && (count != '0);
  assign rx_msg_o = store_rd_msg_i;

  assign state_o = state_q;
  assign active_o = active;
  assign activate_o = activate;
  assign aligned_o = aligned_q;
  assign seen_aligned_o = seen_q;
  assign down_o = down_q;
  assign crc_errors_o = crc_errors_q;

  // receive buffer
  `DDB_ASSERT(rx_count_in_range, count <= SEQ_W'(RX_DEPTH))
  `DDB_ASSERT(rx_no_overflow, commit |-> !full)
  `DDB_ASSERT(rx_commit_consecutive, commit |-> (header_q.seq == write_q))
  `DDB_ASSERT(rx_read_row, read_row_q == (RX_DEPTH'(1) << read_q[INDEX_W-1:0]))
  `DDB_ASSERT(rx_pop_when_valid, rx_pop_i |-> rx_valid_o)
  `DDB_ASSERT(rx_empty_unless_active, !active |-> (count == '0))
  `DDB_ASSERT(rx_read_row_not_written,
              rx_valid_o |-> !(|store_wr_lane_o) || (store_wr_index_o != read_q[INDEX_W-1:0]))

  // link state
  `DDB_ASSERT(rx_down_after_active, down_o |-> (state_q == LINK_DOWN) && $past(active))
  `DDB_ASSERT(rx_down_one_cycle, down_o |=> !down_o)
  `DDB_ASSERT(rx_active_needs_alignment, activate |-> aligned_d)
  `DDB_ASSERT_KNOWN(rx_state_known, state_q)
  `DDB_ASSERT_KNOWN(rx_valid_known, rx_valid_o)
  `DDB_ASSERT(rx_msg_known, rx_valid_o |-> !$isunknown(rx_msg_o))

endmodule
