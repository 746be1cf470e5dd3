module ddb_formal_link
  import ddb_pkg::*;
(
    input logic                  clk_i,
    input logic                  send_valid_i,
    input logic [1:0]            rx_pop_i,
    input logic [1:0]            null_hold_i,
    input logic [1:0]            phy_ready_i,
    input logic [1:0]            drop_i,
    input logic [1:0][PHY_W-1:0] flip_i,
    input logic [1:0]            format_i
);

  localparam int unsigned ENDS = 2;
  localparam int unsigned SENDER = 0;
  localparam int unsigned RECEIVER = 1;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned BEAT_W = $clog2(FLIT_BEATS);

  function automatic msg_t tagged_msg(logic [TAG_W-1:0] tag, logic [1:0] format);
    msg_t msg;
    msg = '0;
    msg.ftype = tag[0] ? FLIT_RELEASE : FLIT_ARRIVE;
    msg.group = FLIT_GROUP_W'(tag);
    msg.sense = tag[1];
    msg.epoch = tag[3:1];
    // of the operator a link carries only the fold format
    msg.op = fold_op(fold_fmt_e'(format + tag[1:0]));
    msg.operand = {~{(PHY_W / TAG_W) {tag}}, {(PHY_W / TAG_W) {tag}}};
    return msg;
  endfunction

  // reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Bring-up takes about fifty cycles, too deep to search, so it runs on a clean channel with no
  // traffic. The proof script simulates it and starts the search in the first cycle that both
  // ends are ACTIVE, from which every input is free.
  localparam link_cfg_t LINK_CFG = '{enable: 1'b1, hold_down: 1'b0};
  localparam link_timing_t LINK_TIMING = '{
      replay_timer: LINK_TIMER_W'(16),
      retry_limit: 8'd1,
      keepalive: KEEPALIVE_RESET,
      idle_down: IDLE_DOWN_RESET
  };

  // two ends
  logic         [ENDS-1:0]             tx_valid;
  msg_t         [ENDS-1:0]             tx_msg;
  logic         [ENDS-1:0]             tx_ready;
  logic         [ENDS-1:0][SLOT_W-1:0] tx_free;
  logic         [ENDS-1:0]             rx_valid;
  logic         [ENDS-1:0]             rx_early;
  msg_t         [ENDS-1:0]             rx_msg;
  logic         [ENDS-1:0]             rx_commit;
  link_status_t [ENDS-1:0]             status;
  logic         [ENDS-1:0]             down;
  logic         [ENDS-1:0][ PHY_W-1:0] phy_tx_data;
  logic         [ENDS-1:0]             phy_tx_valid;
  logic         [ENDS-1:0][ PHY_W-1:0] phy_rx_data;
  logic         [ENDS-1:0]             phy_rx_valid;
  logic         [ENDS-1:0]             active;
  logic                                up_q;
  logic                                send_valid;
  logic         [ENDS-1:0]             rx_pop;
  logic         [ENDS-1:0]             null_hold;
  logic         [ENDS-1:0]             phy_ready;
  logic         [ENDS-1:0]             drop;
  logic         [ENDS-1:0][ PHY_W-1:0] flip;

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    ddb_link u_link (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .cfg_i         (LINK_CFG),
        .timing_i      (LINK_TIMING),
        .retrain_i     (1'b0),
        .tx_valid_i    (tx_valid[e]),
        .tx_msg_i      (tx_msg[e]),
        .tx_ready_o    (tx_ready[e]),
        .tx_free_o     (tx_free[e]),
        .null_hold_i   (null_hold[e]),
        .rx_valid_o    (rx_valid[e]),
        .rx_early_o    (rx_early[e]),
        .rx_msg_o      (rx_msg[e]),
        .rx_pop_i      (rx_pop[e]),
        .rx_commit_o   (rx_commit[e]),
        .status_o      (status[e]),
        .down_o        (down[e]),
        .phy_tx_data_o (phy_tx_data[e]),
        .phy_tx_valid_o(phy_tx_valid[e]),
        .phy_tx_ready_i(phy_ready[e]),
        .phy_rx_data_i (phy_rx_data[e]),
        .phy_rx_valid_i(phy_rx_valid[e]),
        .phy_link_up_i (1'b1)
    );

    assign active[e] = status[e].state == LINK_ACTIVE;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      up_q <= 1'b0;
    end else if (active[SENDER] && active[RECEIVER]) begin
      up_q <= 1'b1;
    end
  end

  assign send_valid = up_q && send_valid_i;
  assign rx_pop = up_q ? rx_pop_i : '0;
  assign null_hold = up_q ? null_hold_i : '0;
  assign phy_ready = up_q ? phy_ready_i : '1;
  assign drop = up_q ? drop_i : '0;
  assign flip = up_q ? flip_i : '0;

  // channel from end e to the other end: it can stall, drop whole flits and corrupt one beat per flit
  for (genvar e = 0; e < ENDS; e++) begin : g_channel
    logic              fire;
    logic              dropping;
    logic [BEAT_W-1:0] beat_q;
    logic              drop_q;
    logic              corrupted_q;
    logic              valid_q;
    logic [ PHY_W-1:0] data_q;

    assign fire = phy_tx_valid[e] && phy_ready[e];
    assign dropping = (beat_q == '0) ? drop[e] : drop_q;

    always_comb begin
      if (started_q) begin
        a_one_beat_per_flit : assume ((flip[e] == '0) || (fire && !corrupted_q));
`ifdef DDB_FORMAL_INVERT_BEAT
        a_invert_beat : assume ((flip[e] == '0) || (flip[e] == '1));
`endif
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_n) begin
        beat_q <= '0;
        drop_q <= 1'b0;
        corrupted_q <= 1'b0;
        valid_q <= 1'b0;
      end else begin
        valid_q <= fire && !dropping;
        if (fire) begin
          beat_q <= beat_q + BEAT_W'(1);
          drop_q <= dropping;
          corrupted_q <= (beat_q != BEAT_W'(FLIT_BEATS - 1)) && (corrupted_q || (flip[e] != '0));
        end
      end
      data_q <= phy_tx_data[e] ^ flip[e];
    end

    assign phy_rx_valid[ENDS-1-e] = valid_q;
    assign phy_rx_data[ENDS-1-e]  = data_q;
  end

  // sender numbers its messages, counting from zero in every link session
  logic [TAG_W-1:0] sent_q;
  logic             accept;
  logic [      1:0] first_format;

  assign accept = tx_valid[SENDER] && tx_ready[SENDER] && active[SENDER];
  assign tx_valid[SENDER] = send_valid;
  assign tx_msg[SENDER] = tagged_msg(sent_q, first_format);
  assign tx_valid[RECEIVER] = 1'b0;
  assign tx_msg[RECEIVER] = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n || !active[SENDER]) begin
      sent_q <= '0;
    end else if (accept) begin
      sent_q <= sent_q + TAG_W'(1);
    end
  end

  // receiver expects the next number on every delivery, a pop of a whole head or a commit
  localparam int unsigned LAG_W = $clog2(RX_EARLY_LAG + 1);

  logic [TAG_W-1:0] expected_q;
  logic [LAG_W-1:0] claim_age_q;
  logic             pop;
  logic             claim;
  logic             commit;
  logic             deliver;
  logic             claiming;
  logic             decision;
  msg_t             expected_msg;
  msg_t             claimed_q;

  assign pop = rx_valid[RECEIVER] && rx_pop[RECEIVER] && !rx_early[RECEIVER];
  assign claim = rx_valid[RECEIVER] && rx_pop[RECEIVER] && rx_early[RECEIVER];
  assign commit = rx_commit[RECEIVER];
  assign deliver = pop || commit;
  assign claiming = claim_age_q != '0;
  assign decision = claim_age_q == LAG_W'(RX_EARLY_LAG);
  assign expected_msg = tagged_msg(expected_q, first_format);

  always_ff @(posedge clk_i) begin
    if (!rst_n || !active[RECEIVER]) begin
      expected_q <= '0;
    end else if (deliver) begin
      expected_q <= expected_q + TAG_W'(1);
    end
  end

  // The first message of a session takes any fold format, so that every format is delivered within
  // the depth of the bounded runs, and each later message takes the next one.
  logic [1:0] first_format_q;

  assign first_format = ((sent_q == '0) && (expected_q == '0)) ? format_i : first_format_q;

  always_ff @(posedge clk_i) begin
    first_format_q <= first_format;
  end

  // cycles since the last claim, up to its decision cycle, and the header it claimed
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      claim_age_q <= '0;
      claimed_q   <= '0;
    end else if (claim) begin
      claim_age_q <= LAG_W'(1);
      claimed_q   <= rx_msg[RECEIVER];
    end else if (claiming && !decision) begin
      claim_age_q <= claim_age_q + LAG_W'(1);
    end else begin
      claim_age_q <= '0;
    end
  end

  always_comb begin
    if (started_q) begin
      if (deliver) begin
        p_link_in_order : assert (rx_msg[RECEIVER] == expected_msg);
      end
      // a commit delivers the message whose header was claimed
      if (commit) begin
        p_link_claim_header :
        assert ((rx_msg[RECEIVER].ftype == claimed_q.ftype) &&
                (rx_msg[RECEIVER].group == claimed_q.group) &&
                (rx_msg[RECEIVER].sense == claimed_q.sense) &&
                (rx_msg[RECEIVER].epoch == claimed_q.epoch) &&
                (rx_msg[RECEIVER].op == claimed_q.op));
      end
      p_link_claim_quiet : assert (!claiming || !rx_valid[RECEIVER]);
      p_link_commit_decision : assert (!commit || decision);
    end
  end

  // reach: a message accepted before a corrupted flit arrives, delivered after the replay that
  // follows, a commit, and a lapsed claim delivered later by a pop
  logic                    errored_q;
  logic                    replayed_q;
  logic                    lapsed_q;
  logic [       TAG_W-1:0] errored_tag_q;
  logic [LINK_COUNT_W-1:0] errored_replays_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || !up_q) begin
      errored_q <= 1'b0;
      replayed_q <= 1'b0;
      errored_tag_q <= '0;
      errored_replays_q <= '0;
    end else begin
      if ((status[RECEIVER].crc_errors != '0) && !errored_q) begin
        errored_q <= 1'b1;
        errored_tag_q <= sent_q;
        errored_replays_q <= status[SENDER].replays;
      end
      if (errored_q && (status[SENDER].replays != errored_replays_q)) begin
        replayed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n || deliver) begin
      lapsed_q <= 1'b0;
    end else if (decision && !commit) begin
      lapsed_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q) begin
      c_replay_delivery : cover (deliver && replayed_q && (expected_q < errored_tag_q));
      c_commit : cover (commit);
      c_lapsed_pop : cover (pop && lapsed_q);
      c_narrow_delivery : cover (deliver && replayed_q && (rx_msg[RECEIVER].op == OP_HADD));
    end
  end

  // Nothing sequenced ever goes the other way. A corrupted header beat can still raise an early
  // head there, because the CRC is not yet in, so only whole heads and commits are ruled out.
  always_comb begin
    if (started_q) begin
      p_link_reverse_quiet : assert ((!rx_valid[SENDER] || rx_early[SENDER]) && !rx_commit[SENDER]);
    end
  end

  logic unused_link;
  assign unused_link = ^{tx_free, down, rx_msg[SENDER]};

endmodule
