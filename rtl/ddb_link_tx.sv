module ddb_link_tx
  import ddb_pkg::*;
#(
    localparam int unsigned BODY_BEATS = FLIT_BEATS - 1,
    localparam int unsigned INDEX_W = $clog2(REPLAY_DEPTH)
) (
    input  logic                            clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // the receiver owns the idle field
    /* verilator lint_off UNUSEDSIGNAL */
    input  link_timing_t                    timing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         active_i,
    input  logic                         activate_i,
    input  logic                         route_i,
    input  logic                         link_up_i,
    input  logic                         aligned_i,
    input  logic                         seen_aligned_i,
    input  logic                         session_i,
    input  logic                         peer_session_i,
    input  logic                         peer_up_i,
    input  logic                         tx_valid_i,
    output logic                         tx_ready_o,
    input  logic                         null_hold_i,
    output logic      [      SLOT_W-1:0] tx_free_o,
    output logic      [  BODY_BEATS-1:0] store_wr_lane_o,
    output logic      [     INDEX_W-1:0] store_wr_index_o,
    output logic      [REPLAY_DEPTH-1:0] store_rd_row_o,
    input  msg_t                         store_rd_msg_i,
    input  logic                         peer_valid_i,
    input  logic      [       SEQ_W-1:0] peer_ack_i,
    input  logic      [    CREDIT_W-1:0] peer_credit_i,
    input  logic                         peer_nak_i,
    input  logic      [       SEQ_W-1:0] local_ack_i,
    input  logic      [    CREDIT_W-1:0] local_credit_i,
    input  logic                         ack_again_i,
    input  logic                         nak_request_i,
    output logic                         retry_exceeded_o,
    output logic      [LINK_COUNT_W-1:0] replays_o,
    output logic      [       PHY_W-1:0] phy_tx_data_o,
    output logic                         phy_tx_valid_o,
    input  logic                         phy_tx_ready_i
);

  `include "ddb_assert.svh"

  localparam int unsigned BEAT_W = $clog2(FLIT_BEATS);
  localparam int unsigned RETRY_W = RETRY_LIMIT_W;
  localparam logic [BEAT_W-1:0] BEAT_HEADER = BEAT_W'(FLIT_HEADER_BEAT);
  localparam logic [BEAT_W-1:0] BEAT_MID = BEAT_W'(FLIT_MID_BEAT);
  localparam logic [BEAT_W-1:0] BEAT_TAIL = BEAT_W'(FLIT_TAIL_BEAT);
  localparam logic [BEAT_W-1:0] BEAT_CRC = BEAT_W'(FLIT_CRC_BEAT);
  localparam logic [SEQ_W-1:0] SEQ_NONE = '1;
  localparam logic [SEQ_W:0] WINDOW = (SEQ_W + 1)'(REPLAY_DEPTH);
  localparam int unsigned OWED_W = $clog2(NULL_HOLD_MAX + 1);

  typedef enum logic [1:0] {
    KIND_TRAIN,
    KIND_NULL,
    KIND_NAK,
    KIND_SEQ
  } kind_e;

  // sequence state: ack_q is the last acknowledged number, send_q the next to put on the wire,
  // high_q the next never sent and tail_q the next to be assigned
  logic [SEQ_W-1:0] ack_d, ack_q;
  logic [SEQ_W-1:0] send_d, send_q;
  logic [SEQ_W-1:0] high_d, high_q;
  logic [SEQ_W-1:0] tail_d, tail_q;
  logic [CREDIT_W-1:0] credit_d, credit_q;
  logic [SEQ_W-1:0] ack_sent_d, ack_sent_q;
  logic [CREDIT_W-1:0] credit_sent_d, credit_sent_q;
  logic again_d, again_q;
  logic nak_owed_d, nak_owed_q;
  logic [LINK_TIMER_W-1:0] replay_timer_d, replay_timer_q;
  logic [LINK_TIMER_W-1:0] keepalive_d, keepalive_q;
  logic [RETRY_W-1:0] retry_d, retry_q;
  logic [LINK_COUNT_W-1:0] replays_d, replays_q;
  logic [OWED_W-1:0] owed_age_d, owed_age_q;
  logic null_hold_d, null_hold_q;

  // beat register
  logic [PHY_W-1:0] beat_d, beat_q;
  logic beat_valid_d, beat_valid_q;
  logic [BEAT_W-1:0] beat_index_d, beat_index_q;
  kind_e kind_d, kind_q;
  logic [SEQ_W-1:0] flit_seq_d, flit_seq_q;
  logic poison_d, poison_q;

  logic carry;
  logic [SEQ_W-1:0] used;
  logic [SEQ_W-1:0] outstanding;
  logic [SEQ_W-1:0] credit_used;
  logic full;
  logic blocked;
  logic seq_eligible;
  logic accept;

  assign carry = active_i && route_i;
  assign used = tail_q - ack_q - SEQ_W'(1);
  assign outstanding = high_q - ack_q - SEQ_W'(1);
  assign credit_used = high_q - credit_q;
  assign full = used == SEQ_W'(REPLAY_DEPTH);
  assign blocked = credit_used == SEQ_W'(RX_DEPTH);
  assign seq_eligible = carry && peer_up_i && (send_q != tail_q) &&
      ((send_q != high_q) || !blocked);

  // admission into the replay store
  assign accept = tx_valid_i && carry && !full;
  assign tx_ready_o = !carry || !full;
  assign tx_free_o = carry ? SLOT_W'(SEQ_W'(REPLAY_DEPTH) - used) : '0;

  assign store_wr_lane_o = accept ? '1 : '0;
  assign store_wr_index_o = tail_q[INDEX_W-1:0];

  // acknowledgment and credit from the peer
  logic [SEQ_W-1:0] ack_distance;
  logic [CREDIT_W-1:0] credit_distance;
  logic ack_in_window;
  logic progress;
  logic credit_in_window;

  assign ack_distance = peer_ack_i - ack_q;
  assign credit_distance = peer_credit_i - credit_q;
  assign ack_in_window = ack_distance <= outstanding;
  assign credit_in_window = credit_distance <= credit_used;
  assign progress = carry && peer_valid_i && ack_in_window && (ack_distance != '0);

  // beat scheduling
  logic beat_move;
  logic in_flit;
  logic slot_free;
  logic continue_flit;
  logic start_flit;
  kind_e start_kind;
  logic keepalive_due;
  logic owed;
  logic null_due;
  logic overdue;
  logic null_owed;
  logic [BEAT_W-1:0] next_index;
  kind_e next_kind;
  logic load;
  logic [INDEX_W-1:0] read_index;

  assign beat_move = beat_valid_q && phy_tx_ready_i;
  assign in_flit = beat_valid_q && (beat_index_q != BEAT_CRC);
  assign slot_free = !beat_valid_q || beat_move;
  assign continue_flit = slot_free && in_flit;

  assign keepalive_due = (timing_i.keepalive != '0) && (keepalive_q >= timing_i.keepalive);
  assign owed = (ack_sent_q != local_ack_i) || (credit_sent_q != local_credit_i) || again_q;
  assign null_due = owed || keepalive_due;
  assign overdue = owed_age_q == OWED_W'(NULL_HOLD_MAX);
  assign null_owed = (keepalive_due && !null_hold_q) || (owed && !null_hold_q);

  always_comb begin
    start_flit = 1'b0;
    start_kind = KIND_TRAIN;
    if (slot_free && !in_flit) begin
      if (!active_i) begin
        start_flit = link_up_i;
      end else if (nak_owed_q) begin
        start_flit = 1'b1;
        start_kind = KIND_NAK;
      end else if (seq_eligible) begin
        start_flit = 1'b1;
        start_kind = KIND_SEQ;
      end else if (null_owed) begin
        start_flit = 1'b1;
        start_kind = KIND_NULL;
      end
    end
  end

  assign load = start_flit || continue_flit;
  assign next_index = start_flit ? BEAT_HEADER : beat_index_q + BEAT_W'(1);
  assign next_kind = start_flit ? start_kind : kind_q;
  assign read_index = in_flit ? flit_seq_q[INDEX_W-1:0] : send_q[INDEX_W-1:0];

  // beat contents; ack and credit are taken as the tail beat is loaded
  logic [PHY_W-1:0] crc;
  flit_beat0_t header;
  flit_beat2_t tail;
  logic [PHY_W-1:0] train_flags;
  logic [PHY_W-1:0] echo_flags;
  logic tail_load;

  always_comb begin
    header = '0;
    unique case (next_kind)
      KIND_TRAIN: header = flit_beat0_t'(TRAIN_MARKER);
      KIND_NULL:  header.ftype = FLIT_NULL;
      KIND_NAK:   header.ftype = FLIT_NAK;
      default: begin
        header.ftype = store_rd_msg_i.ftype;
        header.group = store_rd_msg_i.group;
        header.sense = store_rd_msg_i.sense;
        header.epoch = store_rd_msg_i.epoch;
        header.op = store_rd_msg_i.op;
        header.seq = send_q;
        header.operand_lo = store_rd_msg_i.operand[FLIT_OPERAND_LO_W-1:0];
      end
    endcase
  end

  always_comb begin
    tail = '0;
    if (next_kind == KIND_SEQ) begin
      tail.operand_hi = store_rd_msg_i.operand[DATA_W-1-:FLIT_OPERAND_HI_W];
    end
    if (next_kind != KIND_TRAIN) begin
      tail.ack = local_ack_i;
      tail.credit = local_credit_i;
    end
  end

  always_comb begin
    train_flags = '0;
    train_flags[TRAIN_ALIGNED] = aligned_i;
    train_flags[TRAIN_SEEN_ALIGNED] = seen_aligned_i;
    train_flags[TRAIN_SESSION] = session_i;
    train_flags[TRAIN_ECHO] = seen_aligned_i && peer_session_i;
  end

  always_comb begin
    echo_flags = '0;
    echo_flags[TRAIN_ECHO] = peer_session_i;
  end

  always_comb begin
    beat_d = beat_q;
    if (load) begin
      unique case (next_index)
        BEAT_HEADER: beat_d = header;
        BEAT_MID: begin
          unique case (next_kind)
            KIND_TRAIN: beat_d = train_flags;
            KIND_SEQ: beat_d = store_rd_msg_i.operand[FLIT_OPERAND_LO_W+:FLIT_OPERAND_MID_W];
            default: beat_d = echo_flags;
          endcase
        end
        BEAT_TAIL: beat_d = tail;
        default: beat_d = poison_d ? ~crc : crc;
      endcase
    end
  end

  ddb_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(load && (next_index != BEAT_CRC)),
      .start_i(start_flit),
      .data_i (beat_d),
      .crc_o  (crc)
  );

  assign beat_valid_d = load || (beat_valid_q && !beat_move);
  assign beat_index_d = load ? next_index : beat_index_q;
  assign kind_d = load ? next_kind : kind_q;
  assign flit_seq_d = (start_flit && (start_kind == KIND_SEQ)) ? send_q : flit_seq_q;
  assign tail_load = load && (next_index == BEAT_TAIL) && (next_kind != KIND_TRAIN);

  // a sequenced flit that is cut off by link-down or a route change goes out with a bad crc,
  // because its slot may already belong to someone else
  assign poison_d = !start_flit && (poison_q || ((kind_q == KIND_SEQ) && !carry));

  // replay on a NAK or when the timer runs out, or give up after too many in a row
  logic [SEQ_W-1:0] ack_next;
  logic [SEQ_W-1:0] send_after_start;
  logic [SEQ_W:0] send_distance;
  logic outstanding_after_ack;
  logic phy_stall;
  logic phy_progress;
  logic timer_run;
  logic timer_expired;
  logic stall_expired;
  logic trigger;
  logic retry_left;
  logic attempt;
  logic replay;
  logic start_seq;

  assign ack_next = progress ? peer_ack_i : ack_q;
  assign outstanding_after_ack = high_q != ack_next + SEQ_W'(1);
  assign start_seq = start_flit && (start_kind == KIND_SEQ);
  assign send_after_start = start_seq ? send_q + SEQ_W'(1) : send_q;
  assign send_distance = {1'b0, send_after_start - ack_q};

  // A flit that waits for credit runs no timer, because a far end that holds its credits is
  // waiting for one of its own ports. A beat that the phy does not take runs it, and that expiry
  // counts towards the retry limit even with nothing outstanding.
  assign phy_stall = beat_valid_q && !phy_tx_ready_i;
  assign phy_progress = beat_move && (outstanding == '0);
  assign timer_run = carry && ((outstanding != '0) || phy_stall);
  assign timer_expired = (timing_i.replay_timer != '0) && (replay_timer_q >= timing_i.replay_timer);
  assign stall_expired = timer_expired && phy_stall;
  assign trigger = carry && ((((peer_valid_i && peer_nak_i) || timer_expired) &&
      outstanding_after_ack) || stall_expired);
  assign retry_left = retry_q < RETRY_W'(timing_i.retry_limit);
  assign attempt = trigger && retry_left;
  assign replay = attempt && outstanding_after_ack;
  assign retry_exceeded_o = trigger && !retry_left;

  always_comb begin
    send_d = send_after_start;
    if (progress && ({1'b0, ack_distance} >= send_distance)) begin
      send_d = ack_next + SEQ_W'(1);
    end
    if (replay) begin
      send_d = ack_next + SEQ_W'(1);
    end
  end

  assign ack_d = ack_next;
  assign high_d = (start_seq && (send_q == high_q)) ? high_q + SEQ_W'(1) : high_q;
  assign tail_d = accept ? tail_q + SEQ_W'(1) : tail_q;
  assign credit_d = (carry && peer_valid_i && credit_in_window) ? peer_credit_i : credit_q;

  always_comb begin
    retry_d = retry_q;
    if (progress || phy_progress) begin
      retry_d = '0;
    end
    if (attempt) begin
      retry_d = retry_d + RETRY_W'(1);
    end
  end

  always_comb begin
    replay_timer_d = replay_timer_q + LINK_TIMER_W'(1);
    if (progress || attempt || !timer_run) begin
      replay_timer_d = '0;
    end else if (replay_timer_q == '1) begin
      replay_timer_d = replay_timer_q;
    end
  end

  assign replays_d = (attempt && (replays_q != '1)) ? replays_q + LINK_COUNT_W'(1) : replays_q;

  // what the peer is owed
  assign ack_sent_d = tail_load ? local_ack_i : ack_sent_q;
  assign credit_sent_d = tail_load ? local_credit_i : credit_sent_q;
  assign again_d = ack_again_i || (again_q && !tail_load);
  assign nak_owed_d = nak_request_i || (nak_owed_q && !(start_flit && (start_kind == KIND_NAK)));

  // A message on its way holds back NULLs only while it can be sent when it arrives, and never
  // past NULL_HOLD_MAX cycles of an owed acknowledgment, credit or keep-alive, so both loops keep
  // running and the far end never idles down. The hold is registered to keep it off the beat
  // path, so a NULL can still start in the first cycle of a hold. The hub raises the hold at least
  // three cycles before it hands the message on, and such a NULL has left the wire by then.
  assign null_hold_d = null_hold_i && carry && peer_up_i && !blocked && !full &&
      (owed_age_d != OWED_W'(NULL_HOLD_MAX));

  // cycles a NULL has been owed since the last flit took ack and credit
  always_comb begin
    owed_age_d = owed_age_q;
    if (!null_due || tail_load) begin
      owed_age_d = '0;
    end else if (!overdue) begin
      owed_age_d = owed_age_q + OWED_W'(1);
    end
  end

  always_comb begin
    keepalive_d = keepalive_q;
    if (start_flit) begin
      keepalive_d = '0;
    end else if (keepalive_q != '1) begin
      keepalive_d = keepalive_q + LINK_TIMER_W'(1);
    end
  end

  // one-hot read row for the next cycle, so that the store reads through and-or cells
  logic [INDEX_W-1:0] read_index_d;
  logic [REPLAY_DEPTH-1:0] read_row_q;

  assign read_index_d = (beat_valid_d && (beat_index_d != BEAT_CRC)) ? flit_seq_d[INDEX_W-1:0] :
      (active_i ? send_d[INDEX_W-1:0] : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q <= REPLAY_DEPTH'(1);
    end else begin
      read_row_q <= REPLAY_DEPTH'(1) << read_index_d;
    end
  end

  assign store_rd_row_o = read_row_q;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      beat_valid_q <= 1'b0;
      beat_index_q <= BEAT_CRC;
      kind_q <= KIND_TRAIN;
      flit_seq_q <= '0;
      poison_q <= 1'b0;
      replays_q <= '0;
    end else begin
      beat_q <= beat_d;
      beat_valid_q <= beat_valid_d;
      beat_index_q <= beat_index_d;
      kind_q <= kind_d;
      flit_seq_q <= flit_seq_d;
      poison_q <= poison_d;
      replays_q <= replays_d;
    end
  end

  // sequence state is cleared whenever the link is not active
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= SEQ_NONE;
      send_q <= '0;
      high_q <= '0;
      tail_q <= '0;
      credit_q <= '0;
      ack_sent_q <= SEQ_NONE;
      credit_sent_q <= '0;
      replay_timer_q <= '0;
      keepalive_q <= '0;
      retry_q <= '0;
      owed_age_q <= '0;
      null_hold_q <= 1'b0;
    end else if (!active_i) begin
      ack_q <= SEQ_NONE;
      send_q <= '0;
      high_q <= '0;
      tail_q <= '0;
      credit_q <= '0;
      ack_sent_q <= SEQ_NONE;
      credit_sent_q <= '0;
      replay_timer_q <= '0;
      keepalive_q <= '0;
      retry_q <= '0;
      owed_age_q <= '0;
      null_hold_q <= 1'b0;
    end else begin
      ack_q <= ack_d;
      send_q <= send_d;
      high_q <= high_d;
      tail_q <= tail_d;
      credit_q <= credit_d;
      ack_sent_q <= ack_sent_d;
      credit_sent_q <= credit_sent_d;
      replay_timer_q <= replay_timer_d;
      keepalive_q <= keepalive_d;
      retry_q <= retry_d;
      owed_age_q <= owed_age_d;
      null_hold_q <= null_hold_d;
    end
  end

  // requests made in the cycle the link turns active are kept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      again_q <= 1'b0;
      nak_owed_q <= 1'b0;
    end else if (!active_i && !activate_i) begin
      again_q <= 1'b0;
      nak_owed_q <= 1'b0;
    end else begin
      again_q <= again_d;
      nak_owed_q <= nak_owed_d;
    end
  end

  assign replays_o = replays_q;
  assign phy_tx_data_o = beat_q;
  assign phy_tx_valid_o = beat_valid_q;

  // replay window and credits
  `DDB_ASSERT(tx_used_in_window, {1'b0, used} <= WINDOW)
  `DDB_ASSERT(tx_outstanding_within_used, outstanding <= used)
  `DDB_ASSERT(tx_send_within_sent, (send_q - ack_q - SEQ_W'(1)) <= outstanding)
  `DDB_ASSERT(tx_credits_held, {1'b0, credit_used} <= (SEQ_W + 1)'(RX_DEPTH))
  `DDB_ASSERT(tx_new_flit_has_credit, (start_seq && (send_q == high_q)) |-> !blocked)
  `DDB_ASSERT(tx_accept_has_room, accept |-> !full)
  `DDB_ASSERT(tx_read_row, read_row_q == (REPLAY_DEPTH'(1) << read_index))
  // a body lane of a flit on the wire is read from a row rewritten in the cycle before only when
  // an acknowledgment has freed that flit's entry, and the peer then drops the flit as a duplicate
  `DDB_ASSERT(tx_read_after_store_write,
              (load && (next_kind == KIND_SEQ) && (next_index != BEAT_HEADER) && $past(accept)
              && ($past(tail_q[INDEX_W-1:0])
              == read_index)) |-> ((flit_seq_q - ack_q - SEQ_W'(1)) >= used))
  `DDB_ASSERT(tx_idle_when_down, (!active_i && !$past(active_i)
                                 ) |-> (used == '0) && (outstanding == '0))

  // replay timer and retry count
  `DDB_ASSERT(tx_timer_has_cause, (replay_timer_q != '0) |-> $past(timer_run))
  `DDB_ASSERT(tx_timer_restart, (progress || attempt) |=> (replay_timer_q == '0))
  `DDB_ASSERT(tx_credit_wait_not_counted, (attempt && !outstanding_after_ack) |-> phy_stall)
  `DDB_ASSERT(
      tx_stall_expiry_keeps_send,
      (stall_expired && !outstanding_after_ack && !progress) |-> (send_d == send_after_start))
  `DDB_ASSERT(tx_stall_expiry_counted,
              (carry && stall_expired && !outstanding_after_ack && retry_left) |=> (retry_q == $past
              (progress ? RETRY_W'(1) : retry_q + RETRY_W'(1))))
  `DDB_COVER(c_tx_stall_expiry, carry && stall_expired && !outstanding_after_ack && retry_left)
  `DDB_COVER(c_tx_stall_expiry_down,
             carry && stall_expired && !outstanding_after_ack && !retry_left)

  // null hold
  `DDB_ASSERT(tx_null_held, (start_flit && (start_kind == KIND_NULL) && $past
                            (null_hold_i && carry && peer_up_i && !blocked && !full)) |-> overdue)
  `DDB_ASSERT(
      tx_overdue_null_sent,
      (active_i && slot_free && !in_flit && overdue && null_due && !nak_owed_q && !seq_eligible) |-> start_flit && (start_kind == KIND_NULL))
  `DDB_ASSERT(tx_overdue_keepalive_sent,
              (active_i && slot_free && !in_flit && overdue && keepalive_due) |-> start_flit)
  `DDB_ASSERT(tx_owed_age_bound, owed_age_q <= OWED_W'(NULL_HOLD_MAX))

  // phy handshake
  `DDB_ASSERT(tx_phy_hold, (phy_tx_valid_o && !phy_tx_ready_i) |=> phy_tx_valid_o && $stable
                           (phy_tx_data_o))
  `DDB_ASSERT(tx_flit_whole, (phy_tx_valid_o && !phy_tx_ready_i) |=> $stable(beat_index_q))
  `DDB_ASSERT(tx_train_only_when_down, (start_flit && !active_i) |-> (start_kind == KIND_TRAIN))
  `DDB_ASSERT_KNOWN(tx_ready_known, tx_ready_o)
  `DDB_ASSERT_KNOWN(tx_phy_valid_known, phy_tx_valid_o)
  `DDB_ASSERT(tx_phy_data_known, phy_tx_valid_o |-> !$isunknown(phy_tx_data_o))

endmodule
