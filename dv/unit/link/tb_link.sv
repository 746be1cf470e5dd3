module tb_link;

  import ddb_pkg::*;

  // ends 0 and 1 form one link; ends 2 and 3 are the ports of a pair, whose peers are 4 and 5
  localparam int unsigned ENDS = 6;
  localparam int unsigned LINKS = 3;
  localparam int unsigned END_A = 0;
  localparam int unsigned END_B = 1;
  localparam int unsigned END_PRIMARY = 2;
  localparam int unsigned END_BACKUP = 3;
  localparam int unsigned END_PRIMARY_PEER = 4;
  localparam int unsigned END_BACKUP_PEER = 5;
  localparam int unsigned PARTNER[ENDS] = '{1, 0, 4, 5, 2, 3};
  localparam int unsigned LINK_OF[ENDS] = '{0, 0, 1, 2, 1, 2};
  localparam int unsigned MODE_OFF = 0;
  localparam int unsigned MODE_RANDOM = 1;
  localparam int unsigned MODE_SATURATE = 2;

  // scoreboard of one direction: messages accepted while the sender was active, in order
  class scoreboard;
    msg_t sent[$];
    int unsigned mark[$];
    int unsigned dropped[$];
    int unsigned delivered = 0;
    int unsigned lost = 0;
    // delivered messages by the fold format of their operator
    int unsigned formats[4] = '{default: 0};
    string name;

    function new(string name);
      this.name = name;
    endfunction

    function automatic void clear();
      sent.delete();
      mark.delete();
      dropped.delete();
      delivered = 0;
      lost = 0;
      formats = '{default: 0};
    endfunction

    function automatic int unsigned id_of(msg_t msg);
      return 32'(msg.operand[55:32]);
    endfunction

    function automatic void check(msg_t msg, int unsigned downs);
      int unsigned id;
      msg_t expected;
      id = id_of(msg);
      foreach (dropped[index]) begin
        if (dropped[index] == id) begin
          $fatal(1, "%s: message %0d was offered to an inactive link but delivered", name, id);
        end
      end
      while (sent.size() != 0 && id_of(
          sent[0]
      ) != id) begin
        if (mark[0] >= downs) begin
          $fatal(1, "%s: message %0d lost (got %0d) without a link going down", name, id_of(sent[0]
                 ), id);
        end
        void'(sent.pop_front());
        void'(mark.pop_front());
        lost++;
      end
      if (sent.size() == 0) begin
        $fatal(1, "%s: message %0d delivered but not expected (duplicate or reordered)", name, id);
      end
      // of the operator only the fold format is carried
      expected = sent[0];
      expected.op = fold_op(op_fold_fmt(expected.op));
      if (expected != msg) begin
        $fatal(1, "%s: message %0d delivered with other contents", name, id);
      end
      void'(sent.pop_front());
      void'(mark.pop_front());
      delivered++;
      formats[op_fold_fmt(msg.op)]++;
    endfunction

    function automatic void finish(int unsigned downs);
      foreach (sent[index]) begin
        if (mark[index] >= downs) begin
          $fatal(1, "%s: message %0d never delivered", name, id_of(sent[index]));
        end
      end
      lost += sent.size();
      sent.delete();
      mark.delete();
    endfunction
  endclass

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n[ENDS];
  link_cfg_t cfg[ENDS];
  // every end stands for a hub of its own, and the two pair ports share one timing set
  link_timing_t timing[ENDS];
  logic retrain[ENDS];
  logic tx_valid[ENDS];
  msg_t tx_msg[ENDS];
  logic tx_ready[ENDS];
  logic [SLOT_W-1:0] tx_free[ENDS];
  logic null_hold[ENDS];
  logic rx_valid[ENDS];
  logic rx_early[ENDS];
  msg_t rx_msg[ENDS];
  logic rx_pop[ENDS];
  logic rx_commit[ENDS];
  link_status_t status[ENDS];
  logic down[ENDS];
  logic [PHY_W-1:0] phy_tx_data[ENDS];
  logic phy_tx_valid[ENDS];
  logic phy_tx_ready[ENDS];
  logic [PHY_W-1:0] phy_rx_data[ENDS];
  logic phy_rx_valid[ENDS];
  logic link_up[ENDS];

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    if (e != END_PRIMARY && e != END_BACKUP) begin : g_single
      ddb_link u_link (
          .clk_i         (clk),
          .rst_ni        (rst_n[e]),
          .cfg_i         (cfg[e]),
          .timing_i      (timing[e]),
          .retrain_i     (retrain[e]),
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
          .phy_tx_ready_i(phy_tx_ready[e]),
          .phy_rx_data_i (phy_rx_data[e]),
          .phy_rx_valid_i(phy_rx_valid[e]),
          .phy_link_up_i (link_up[e])
      );
    end

    tb_link_phy u_phy (
        .clk_i       (clk),
        .rst_ni      (rst_n[e]),
        .tx_data_i   (phy_tx_data[e]),
        .tx_valid_i  (phy_tx_valid[e]),
        .tx_ready_o  (phy_tx_ready[e]),
        .rx_data_o   (phy_rx_data[PARTNER[e]]),
        .rx_valid_o  (phy_rx_valid[PARTNER[e]]),
        .up_send_i   (link_up[e]),
        .up_receive_i(link_up[PARTNER[e]])
    );
  end

  // parent and backup parent sharing their stores
  localparam int unsigned PAIR = 2;
  logic route;
  link_cfg_t [PAIR-1:0] pair_cfg;
  logic [PAIR-1:0] pair_retrain;
  logic [PAIR-1:0] pair_tx_valid;
  msg_t pair_tx_msg;
  logic [PAIR-1:0] pair_tx_ready;
  logic [PAIR-1:0][SLOT_W-1:0] pair_tx_free;
  logic [PAIR-1:0] pair_rx_valid;
  logic [PAIR-1:0] pair_rx_early;
  msg_t pair_rx_msg;
  logic [PAIR-1:0] pair_rx_pop;
  logic [PAIR-1:0] pair_rx_commit;
  link_status_t [PAIR-1:0] pair_status;
  logic [PAIR-1:0] pair_down;
  logic [PAIR-1:0][PHY_W-1:0] pair_phy_tx_data;
  logic [PAIR-1:0] pair_phy_tx_valid;
  logic [PAIR-1:0] pair_phy_tx_ready;
  logic [PAIR-1:0][PHY_W-1:0] pair_phy_rx_data;
  logic [PAIR-1:0] pair_phy_rx_valid;
  logic [PAIR-1:0] pair_link_up;

  for (genvar port = 0; port < PAIR; port++) begin : g_pair_port
    assign pair_cfg[port] = cfg[END_PRIMARY+port];
    assign pair_retrain[port] = retrain[END_PRIMARY+port];
    assign pair_tx_valid[port] = tx_valid[END_PRIMARY+port];
    assign tx_ready[END_PRIMARY+port] = pair_tx_ready[port];
    assign tx_free[END_PRIMARY+port] = pair_tx_free[port];
    assign rx_valid[END_PRIMARY+port] = pair_rx_valid[port];
    assign rx_early[END_PRIMARY+port] = pair_rx_early[port];
    assign rx_msg[END_PRIMARY+port] = pair_rx_msg;
    assign pair_rx_pop[port] = rx_pop[END_PRIMARY+port];
    assign rx_commit[END_PRIMARY+port] = pair_rx_commit[port];
    assign status[END_PRIMARY+port] = pair_status[port];
    assign down[END_PRIMARY+port] = pair_down[port];
    assign phy_tx_data[END_PRIMARY+port] = pair_phy_tx_data[port];
    assign phy_tx_valid[END_PRIMARY+port] = pair_phy_tx_valid[port];
    assign pair_phy_tx_ready[port] = phy_tx_ready[END_PRIMARY+port];
    assign pair_phy_rx_data[port] = phy_rx_data[END_PRIMARY+port];
    assign pair_phy_rx_valid[port] = phy_rx_valid[END_PRIMARY+port];
    assign pair_link_up[port] = link_up[END_PRIMARY+port];
  end

  // as in the hub, the pair takes the message of the routed port
  assign pair_tx_msg = tx_msg[END_PRIMARY+int'(u_pair.route_q)];

  ddb_link_pair u_pair (
      .clk_i         (clk),
      .rst_ni        (rst_n[END_PRIMARY]),
      .route_i       (route),
      .cfg_i         (pair_cfg),
      .timing_i      (timing[END_PRIMARY]),
      .retrain_i     (pair_retrain),
      .tx_valid_i    (pair_tx_valid),
      .tx_msg_i      (pair_tx_msg),
      .tx_ready_o    (pair_tx_ready),
      .tx_free_o     (pair_tx_free),
      .null_hold_i   (null_hold[END_PRIMARY+int'(u_pair.route_q)]),
      .rx_valid_o    (pair_rx_valid),
      .rx_early_o    (pair_rx_early),
      .rx_msg_o      (pair_rx_msg),
      .rx_pop_i      (pair_rx_pop),
      .rx_commit_o   (pair_rx_commit),
      .status_o      (pair_status),
      .down_o        (pair_down),
      .phy_tx_data_o (pair_phy_tx_data),
      .phy_tx_valid_o(pair_phy_tx_valid),
      .phy_tx_ready_i(pair_phy_tx_ready),
      .phy_rx_data_i (pair_phy_rx_data),
      .phy_rx_valid_i(pair_phy_rx_valid),
      .phy_link_up_i (pair_link_up)
  );

  scoreboard board[ENDS];
  string test_name;
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  longint unsigned deadline = 0;
  int unsigned downs[LINKS];
  int unsigned down_count[ENDS];
  int unsigned next_id[ENDS];
  int unsigned source_mode[ENDS];
  int unsigned source_percent[ENDS];
  int unsigned sink_percent[ENDS];
  bit pop_enable[ENDS];
  // claims of early heads, decided RX_EARLY_LAG cycles later
  int unsigned claim_percent[ENDS];
  bit claim_enable[ENDS];
  int unsigned claim_wait[ENDS];
  msg_t claim_header[ENDS];
  int unsigned claims[ENDS];
  int unsigned commits[ENDS];
  int unsigned lapses[ENDS];
  int unsigned early_heads[ENDS];
  msg_t last_commit[ENDS];
  bit delivered_now[ENDS];
  int unsigned accepted[ENDS];
  int unsigned offered_inactive[ENDS];
  int unsigned stale_below[ENDS];

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (deadline != 0 && cycle > deadline) begin
      $fatal(1, "watchdog: test %s still running at cycle %0d", test_name, cycle);
    end
  end

  function automatic msg_t random_msg(int unsigned sender);
    msg_t msg;
    msg.ftype = flit_type_e'($urandom_range(int'(FLIT_ARRIVE), int'(FLIT_ABORT)));
    msg.group = FLIT_GROUP_W'($urandom);
    msg.sense = 1'($urandom);
    msg.epoch = EPOCH_W'($urandom);
    msg.op = op_e'($urandom_range(0, int'(OP_HMAX)));
    msg.operand = {8'(sender), 24'(next_id[sender]), 32'($urandom)};
    next_id[sender]++;
    return msg;
  endfunction

  for (genvar e = 0; e < ENDS; e++) begin : g_traffic
    assign rx_pop[e] = rx_valid[e] && (rx_early[e] ? claim_enable[e] : pop_enable[e]);
    assign delivered_now[e] = (rx_valid[e] && rx_pop[e] && !rx_early[e]) || rx_commit[e];

    always @(posedge clk) begin
      if (down[e] && rst_n[e]) begin
        downs[LINK_OF[e]]++;
        if (trace) $display("  cycle %0d end %0d down", cycle, e);
        down_count[e]++;
      end

      // source
      if (tx_valid[e] && tx_ready[e]) begin
        if (status[e].state == LINK_ACTIVE &&
            (e < END_PRIMARY || e > END_BACKUP || u_pair.routed[e-END_PRIMARY])) begin
          board[e].sent.push_back(tx_msg[e]);
          board[e].mark.push_back(downs[LINK_OF[e]]);
          accepted[e]++;
        end else begin
          board[e].dropped.push_back(board[e].id_of(tx_msg[e]));
          offered_inactive[e]++;
        end
        tx_valid[e] <= 1'b0;
      end
      if (source_mode[e] == MODE_OFF) begin
        tx_valid[e] <= 1'b0;
      end else if (!tx_valid[e] || tx_ready[e]) begin
        if (source_mode[e] == MODE_SATURATE || $urandom_range(99) < source_percent[e]) begin
          tx_valid[e] <= 1'b1;
          tx_msg[e]   <= random_msg(e);
        end
      end

      // claim decisions
      if (claim_wait[e] != 0) begin
        if (rx_valid[e]) begin
          $fatal(1, "%s: end %0d offers a head while a claim is undecided", test_name, e);
        end
        claim_wait[e]--;
        if (claim_wait[e] == 0) begin
          if (rx_commit[e]) begin
            if (rx_msg[e].ftype != claim_header[e].ftype || rx_msg[e].group != claim_header[e].group
                || rx_msg[e].sense != claim_header[e].sense ||
                rx_msg[e].epoch != claim_header[e].epoch) begin
              $fatal(1, "%s: end %0d committed a flit with another header than it offered",
                     test_name, e);
            end
            commits[e]++;
            last_commit[e] = rx_msg[e];
          end else begin
            lapses[e]++;
          end
        end else if (rx_commit[e]) begin
          $fatal(1, "%s: end %0d commits outside the decision cycle", test_name, e);
        end
      end else if (rx_commit[e]) begin
        $fatal(1, "%s: end %0d commits without a claim", test_name, e);
      end
      if (rx_valid[e] && rx_early[e]) begin
        early_heads[e]++;
      end
      if (rx_valid[e] && rx_pop[e] && rx_early[e]) begin
        claims[e]++;
        claim_wait[e] = RX_EARLY_LAG;
        claim_header[e] = rx_msg[e];
      end

      // sink
      if (delivered_now[e]) begin
        if (board[PARTNER[e]].id_of(rx_msg[e]) < stale_below[PARTNER[e]]) begin
          $fatal(1, "%s: end %0d delivered message %0d, sent before the route change", test_name,
                 e, board[PARTNER[e]].id_of(rx_msg[e]));
        end
        board[PARTNER[e]].check(rx_msg[e], downs[LINK_OF[e]]);
      end
      pop_enable[e] <= $urandom_range(99) < sink_percent[e];
      claim_enable[e] <= $urandom_range(99) < claim_percent[e];
    end
  end

  // NULL flits held back or let through by the hold, at ends A and B
  localparam int unsigned OWED_AGE_W = $clog2(NULL_HOLD_MAX + 1);
  int unsigned held_nulls[2];
  int unsigned nulls_under_hold[2];
  int unsigned worst_blocked_age[2];
  bit tx_owed[2];
  bit tx_blocked[2];
  bit keepalive_due[2];
  // spacing of flit starts while ACTIVE
  longint unsigned last_start[2];
  bit start_seen[2];
  int unsigned widest_gap[2];
  int unsigned narrowest_gap[2];

  for (genvar e = 0; e < 2; e++) begin : g_hold_probe
    logic held;
    logic started;
    assign held = g_end[e].g_single.u_link.u_tx.owed && g_end[e].g_single.u_link.u_tx.null_hold_q
        && !g_end[e].g_single.u_link.u_tx.keepalive_due &&
        g_end[e].g_single.u_link.u_tx.slot_free && !g_end[e].g_single.u_link.u_tx.in_flit &&
        !g_end[e].g_single.u_link.u_tx.seq_eligible && !g_end[e].g_single.u_link.u_tx.nak_owed_q &&
        (status[e].state == LINK_ACTIVE);
    assign started = g_end[e].g_single.u_link.u_tx.start_flit &&
        g_end[e].g_single.u_link.u_tx.null_owed && !g_end[e].g_single.u_link.u_tx.seq_eligible &&
        !g_end[e].g_single.u_link.u_tx.nak_owed_q && (status[e].state == LINK_ACTIVE);
    assign tx_owed[e] = g_end[e].g_single.u_link.u_tx.owed;
    assign tx_blocked[e] = g_end[e].g_single.u_link.u_tx.blocked;
    assign keepalive_due[e] = g_end[e].g_single.u_link.u_tx.keepalive_due;

    always @(posedge clk) begin
      if (held) begin
        held_nulls[e]++;
      end
      if (started && null_hold[e]) begin
        nulls_under_hold[e]++;
      end
      if (null_hold[e] && tx_blocked[e] &&
          g_end[e].g_single.u_link.u_tx.owed_age_q > OWED_AGE_W'(worst_blocked_age[e])) begin
        worst_blocked_age[e] = 32'(g_end[e].g_single.u_link.u_tx.owed_age_q);
      end
      if (g_end[e].g_single.u_link.u_tx.start_flit && (status[e].state == LINK_ACTIVE)) begin
        if (start_seen[e]) begin
          if (32'(cycle - last_start[e]) > widest_gap[e]) begin
            widest_gap[e] = 32'(cycle - last_start[e]);
          end
          if (32'(cycle - last_start[e]) < narrowest_gap[e]) begin
            narrowest_gap[e] = 32'(cycle - last_start[e]);
          end
        end
        start_seen[e] = 1'b1;
        last_start[e] = cycle;
      end
    end
  end

  // last beat each end sent and received
  longint unsigned last_sent[ENDS];
  longint unsigned last_received[ENDS];
  always @(posedge clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (phy_tx_valid[e] && phy_tx_ready[e]) last_sent[e] = cycle;
      if (phy_rx_valid[e]) last_received[e] = cycle;
    end
  end

  // state changes, with +TRACE
  bit trace = 1'b0;
  link_status_t status_seen[ENDS];
  logic seen_flag[ENDS];
  always @(posedge clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (trace && (status[e].state != status_seen[e].state ||
                    status[e].aligned != status_seen[e].aligned)) begin
        $display("  cycle %0d end %0d state %0d aligned %0d", cycle, e, status[e].state,
                 status[e].aligned);
      end
      status_seen[e] <= status[e];
    end
  end

  task automatic clear_hold_counts();
    for (int e = 0; e < 2; e++) begin
      held_nulls[e] = 0;
      nulls_under_hold[e] = 0;
      worst_blocked_age[e] = 0;
      start_seen[e] = 1'b0;
      widest_gap[e] = 0;
      narrowest_gap[e] = '1;
    end
  endtask

  // test steps
  function automatic link_cfg_t default_cfg();
    link_cfg_t value;
    value.enable = 1'b1;
    value.hold_down = 1'b0;
    return value;
  endfunction

  function automatic link_timing_t default_timing();
    link_timing_t value;
    value.replay_timer = REPLAY_TIMER_RESET;
    value.retry_limit = RETRY_LIMIT_RESET;
    value.keepalive = KEEPALIVE_RESET;
    value.idle_down = IDLE_DOWN_RESET;
    return value;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_test(string name, int unsigned budget);
    test_name = name;
    for (int e = 0; e < ENDS; e++) begin
      rst_n[e] = 1'b0;
      cfg[e] = default_cfg();
      timing[e] = default_timing();
      retrain[e] = 1'b0;
      link_up[e] = 1'b0;
      source_mode[e] = MODE_OFF;
      source_percent[e] = 0;
      sink_percent[e] = 100;
      tx_valid[e] = 1'b0;
      tx_msg[e] = '0;
      null_hold[e] = 1'b0;
      pop_enable[e] = 1'b0;
      claim_percent[e] = 0;
      claim_enable[e] = 1'b0;
      claim_wait[e] = 0;
      claims[e] = 0;
      commits[e] = 0;
      lapses[e] = 0;
      early_heads[e] = 0;
      down_count[e] = 0;
      accepted[e] = 0;
      offered_inactive[e] = 0;
      stale_below[e] = 0;
      board[e].clear();
    end
    clear_hold_counts();
    g_end[0].u_phy.defaults();
    g_end[1].u_phy.defaults();
    g_end[2].u_phy.defaults();
    g_end[3].u_phy.defaults();
    g_end[4].u_phy.defaults();
    g_end[5].u_phy.defaults();
    route = 1'b0;
    wait_cycles(4);
    for (int link = 0; link < LINKS; link++) begin
      downs[link] = 0;
    end
    for (int e = 0; e < ENDS; e++) begin
      rst_n[e] = 1'b1;
    end
    deadline = cycle + 64'(budget);
    wait_cycles(2);
    $display("test %s", name);
  endtask

  function automatic bit both_active();
    return status[END_A].state == LINK_ACTIVE && status[END_B].state == LINK_ACTIVE;
  endfunction

  task automatic wait_active(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!both_active()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "%s: link not active after %0d cycles (states %0d %0d)", test_name, limit,
               status[END_A].state, status[END_B].state);
      end
    end
  endtask

  task automatic bring_up();
    link_up[END_A] = 1'b1;
    link_up[END_B] = 1'b1;
    wait_active(2000);
  endtask

  function automatic bit boards_empty();
    for (int e = 0; e < ENDS; e++) begin
      if (board[e].sent.size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // stop the sources and let the sinks empty every direction
  task automatic drain(int unsigned limit);
    int unsigned waited;
    for (int e = 0; e < ENDS; e++) begin
      source_mode[e]  = MODE_OFF;
      sink_percent[e] = 100;
    end
    // a message offered in this cycle can still be accepted at the next edge
    @(posedge clk);
    waited = 0;
    while (!boards_empty() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    for (int e = 0; e < ENDS; e++) begin
      board[e].finish(downs[LINK_OF[e]]);
    end
  endtask

  task automatic random_both(int unsigned percent);
    source_mode[END_A] = MODE_RANDOM;
    source_mode[END_B] = MODE_RANDOM;
    source_percent[END_A] = percent;
    source_percent[END_B] = percent;
  endtask

  task automatic expect_no_downs();
    if (downs[0] + downs[1] + downs[2] != 0) begin
      $fatal(1, "%s: unexpected link-down events (%0d %0d %0d)", test_name, downs[0], downs[1],
             downs[2]);
    end
  endtask

  task automatic report_traffic();
    $display("  a->b delivered %0d lost %0d, b->a delivered %0d lost %0d, downs %0d %0d",
             board[END_A].delivered, board[END_A].lost, board[END_B].delivered, board[END_B].lost,
             down_count[END_A], down_count[END_B]);
  endtask

  task automatic wait_delivered(int unsigned sender, int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (board[sender].delivered < count) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "%s: only %0d of %0d messages delivered", test_name, board[sender].delivered,
               count);
      end
    end
  endtask

  // crc against zlib
  logic crc_valid;
  logic crc_start;
  logic [PHY_W-1:0] crc_data;
  logic [PHY_W-1:0] crc_value;

  ddb_crc32 u_crc (
      .clk_i  (clk),
      .rst_ni (rst_n[END_A]),
      .valid_i(crc_valid),
      .start_i(crc_start),
      .data_i (crc_data),
      .crc_o  (crc_value)
  );

  task automatic test_crc();
    string path;
    string line;
    int file;
    int unsigned count;
    int unsigned checked;
    logic [PHY_W-1:0] words[4];
    logic [PHY_W-1:0] expected;
    start_test("crc", 20000);
    if (!$value$plusargs("CRC_VECTORS=%s", path)) begin
      path = "dv/tests/cases/crc32_vectors.txt";
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "crc: cannot open %s", path);
    end
    checked   = 0;
    crc_valid = 1'b0;
    crc_start = 1'b0;
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") begin
        continue;
      end
      if ($sscanf(
              line, "%h %h %h %h %h %h", count, words[0], words[1], words[2], words[3], expected
          ) != 6) begin
        $fatal(1, "crc: bad line %s", line);
      end
      for (int unsigned word = 0; word < count; word++) begin
        crc_valid = 1'b1;
        crc_start = word == 0;
        crc_data  = words[word];
        @(posedge clk);
        #1;
      end
      crc_valid = 1'b0;
      crc_start = 1'b0;
      #1;
      if (crc_value != expected) begin
        $fatal(1, "crc: %0d words %08x %08x %08x %08x gave %08x, zlib says %08x", count, words[0],
               words[1], words[2], words[3], crc_value, expected);
      end
      checked++;
    end
    $fclose(file);
    if (checked < 100) begin
      $fatal(1, "crc: only %0d vectors read", checked);
    end
    $display("  %0d vectors match zlib", checked);
  endtask

  task automatic test_random();
    start_test("link_random", 60000);
    g_end[END_A].u_phy.corrupt_per_mille = 20;
    g_end[END_A].u_phy.drop_flit_per_mille = 10;
    g_end[END_A].u_phy.ready_percent = 80;
    g_end[END_B].u_phy.corrupt_per_mille = 20;
    g_end[END_B].u_phy.drop_flit_per_mille = 10;
    g_end[END_B].u_phy.ready_percent = 80;
    bring_up();
    for (int e = 0; e < ENDS; e++) begin
      source_mode[e] = MODE_RANDOM;
      source_percent[e] = 30;
    end
    for (int phase = 0; phase < 8; phase++) begin
      for (int e = 0; e < ENDS; e++) begin
        sink_percent[e]   = $urandom_range(20, 100);
        source_percent[e] = $urandom_range(5, 60);
      end
      wait_cycles(2000);
    end
    drain(5000);
    expect_no_downs();
    if (board[END_A].delivered < 1000 || board[END_B].delivered < 1000) begin
      $fatal(1, "%s: too little traffic", test_name);
    end
    foreach (board[END_A].formats[fmt]) begin
      if (board[END_A].formats[fmt] == 0 || board[END_B].formats[fmt] == 0) begin
        $fatal(1, "%s: no message of fold format %0d carried", test_name, fmt);
      end
    end
    $display("  crc errors %0d %0d, replays %0d %0d", status[END_A].crc_errors,
             status[END_B].crc_errors, status[END_A].replays, status[END_B].replays);
    report_traffic();
  endtask

  // the null that carries the ack of flit 0 is lost, so the sender replays and the receiver
  // sees sequence number 0 a second time
  task automatic test_dup_ack();
    int unsigned first_seen;
    start_test("link_dup_ack", 5000);
    // no keep-alive, so only the second acknowledgment can free the entry, and no idle timeout
    // without it
    timing[END_A].keepalive = '0;
    timing[END_B].keepalive = '0;
    timing[END_A].idle_down = '0;
    timing[END_B].idle_down = '0;
    bring_up();
    wait_cycles(50);
    g_end[END_A].u_phy.clear_counts();
    g_end[END_B].u_phy.corrupt_all = 1'b1;
    // drive away from the clock edge, which gated store rows would otherwise race
    #1;
    tx_msg[END_A]   = random_msg(END_A);
    tx_valid[END_A] = 1'b1;
    @(posedge clk);
    while (!tx_ready[END_A]) @(posedge clk);
    #1;
    tx_valid[END_A] = 1'b0;
    wait_delivered(END_A, 1, 200);
    first_seen = g_end[END_A].u_phy.seq_flits[0];
    while (g_end[END_A].u_phy.seq_flits[0] < 2) begin
      @(posedge clk);
      if (cycle > deadline - 1000) begin
        $fatal(1, "%s: flit 0 was never replayed", test_name);
      end
    end
    g_end[END_B].u_phy.corrupt_all = 1'b0;
    if (tx_free[END_A] == SLOT_W'(REPLAY_DEPTH)) begin
      $fatal(1, "%s: flit 0 freed although every acknowledgment was lost", test_name);
    end
    for (int waited = 0; tx_free[END_A] != SLOT_W'(REPLAY_DEPTH); waited++) begin
      @(posedge clk);
      if (waited > 60) begin
        $fatal(1, "%s: duplicate was not acknowledged again", test_name);
      end
    end
    wait_cycles(100);
    drain(500);
    expect_no_downs();
    if (board[END_A].delivered != 1 || first_seen != 1) begin
      $fatal(1, "%s: delivered %0d, first transmissions %0d", test_name, board[END_A].delivered,
             first_seen);
    end
    if (status[END_B].crc_errors != 0) begin
      $fatal(1, "%s: duplicate counted as a crc error", test_name);
    end
    $display("  flit 0 sent %0d times, delivered once, replays %0d",
             g_end[END_A].u_phy.seq_flits[0], status[END_A].replays);
  endtask

  task automatic test_first_flit_corrupt();
    start_test("link_first_flit_corrupt", 8000);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        // second round: traffic waits at the source from before bring-up
        for (int e = 0; e < ENDS; e++) begin
          rst_n[e]   = 1'b0;
          link_up[e] = 1'b0;
        end
        wait_cycles(2);
        rst_n[END_A] = 1'b1;
        rst_n[END_B] = 1'b1;
      end
      g_end[END_A].u_phy.corrupt_next_seq = 1'b1;
      g_end[END_B].u_phy.corrupt_next_seq = 1'b1;
      if (round == 0) begin
        bring_up();
      end else begin
        link_up[END_A] = 1'b1;
        link_up[END_B] = 1'b1;
        while (status[END_A].state != LINK_ACTIVE) @(posedge clk);
      end
      for (int e = 0; e < ENDS; e++) begin
        source_mode[e] = MODE_SATURATE;
      end
      wait_cycles(20);
      source_mode[END_A] = MODE_OFF;
      source_mode[END_B] = MODE_OFF;
      wait_cycles(400);
      if (g_end[END_A].u_phy.corrupt_next_seq || g_end[END_B].u_phy.corrupt_next_seq) begin
        $fatal(1, "%s: no sequenced flit was corrupted", test_name);
      end
      drain(2000);
      expect_no_downs();
      if (board[END_A].delivered == 0 || board[END_A].lost != 0 || board[END_B].lost != 0) begin
        $fatal(1, "%s: round %0d lost messages", test_name, round);
      end
      report_traffic();
    end
  endtask

  task automatic test_bringup_corrupt_train();
    int unsigned skew;
    int unsigned one_sided;
    start_test("bringup_corrupt_train", 200000);
    for (int round = 0; round < 12; round++) begin
      for (int e = 0; e < ENDS; e++) begin
        rst_n[e]   = 1'b0;
        link_up[e] = 1'b0;
      end
      wait_cycles(2);
      rst_n[END_A] = 1'b1;
      rst_n[END_B] = 1'b1;
      downs[0] = 0;
      down_count[END_A] = 0;
      down_count[END_B] = 0;
      g_end[END_A].u_phy.corrupt_per_mille = (round % 3 == 2) ? 300 : 120;
      g_end[END_A].u_phy.ready_percent = (round % 2 == 0) ? 100 : 70;
      g_end[END_A].u_phy.delay = $urandom_range(1, 20);
      g_end[END_B].u_phy.corrupt_per_mille = (round % 3 == 2) ? 300 : 120;
      g_end[END_B].u_phy.ready_percent = (round % 2 == 0) ? 100 : 70;
      g_end[END_B].u_phy.delay = $urandom_range(1, 20);
      skew = $urandom_range(0, 400);
      link_up[round%2] = 1'b1;
      wait_cycles(skew);
      link_up[1-(round%2)] = 1'b1;
      // one end must never stay active for long while the other is not
      one_sided = 0;
      for (int waited = 0; !both_active(); waited++) begin
        @(posedge clk);
        if ((status[END_A].state == LINK_ACTIVE) != (status[END_B].state == LINK_ACTIVE)) begin
          one_sided++;
          if (one_sided > 32'(IDLE_DOWN_RESET) + 100) begin
            $fatal(1, "%s: round %0d one end active alone for %0d cycles", test_name, round,
                   one_sided);
          end
        end else begin
          one_sided = 0;
        end
        if (waited > 20000) begin
          $fatal(1, "%s: round %0d link not active", test_name, round);
        end
      end
      g_end[END_A].u_phy.corrupt_per_mille = 0;
      g_end[END_B].u_phy.corrupt_per_mille = 0;
      downs[0] = 0;
      random_both(30);
      wait_cycles(600);
      drain(1000);
      expect_no_downs();
      if (!both_active() || board[END_A].delivered == 0 || board[END_B].delivered == 0) begin
        $fatal(1, "%s: round %0d no traffic after bring-up", test_name, round);
      end
    end
    report_traffic();
  endtask

  // with hold set, both ends hold NULLs for a message on its way throughout
  task automatic test_both_saturated(bit hold);
    longint unsigned start;
    real rate;
    start_test(hold ? "link_both_saturated_hold" : "link_both_saturated", 40000);
    // no keep-alive nulls to hide a credit that is never returned
    timing[END_A].keepalive = '0;
    timing[END_B].keepalive = '0;
    bring_up();
    null_hold[END_A] = hold;
    null_hold[END_B] = hold;
    source_mode[END_A]  = MODE_SATURATE;
    source_mode[END_B]  = MODE_SATURATE;
    sink_percent[END_A] = 12;
    sink_percent[END_B] = 12;
    wait_cycles(200);
    start = cycle;
    wait_delivered(END_A, 600, 30000);
    wait_delivered(END_B, 600, 30000);
    // the receivers, not the credits, must set the pace
    rate = real'(board[END_A].delivered + board[END_B].delivered) / real'(2 * (cycle - start));
    $display("  %0.3f messages per cycle per direction with 0.12 drained", rate);
    if (rate < 0.10) begin
      $fatal(1, "%s: credit loop starves the link", test_name);
    end
    drain(2000);
    expect_no_downs();
    if (status[END_A].replays != 0 || status[END_B].replays != 0) begin
      $fatal(1, "%s: %0d and %0d replays without any corruption", test_name, status[END_A].replays,
             status[END_B].replays);
    end
    if (hold) begin
      $display("  nulls held %0d %0d, sent under the hold %0d %0d", held_nulls[END_A],
               held_nulls[END_B], nulls_under_hold[END_A], nulls_under_hold[END_B]);
      // A saturated end owes a NULL almost only while it waits for credit, where the hold does not
      // apply, so sparse traffic follows, in which each receiver owes its acknowledgment with
      // credit in hand and nothing of its own to send.
      clear_hold_counts();
      random_both(2);
      wait_cycles(600);
      drain(1000);
      expect_no_downs();
      $display("  sparse traffic: nulls held %0d %0d, sent under the hold %0d %0d", held_nulls[END_A],
               held_nulls[END_B], nulls_under_hold[END_A], nulls_under_hold[END_B]);
      if (held_nulls[END_A] == 0 || held_nulls[END_B] == 0 || nulls_under_hold[END_A] == 0 ||
          nulls_under_hold[END_B] == 0) begin
        $fatal(1, "%s: the hold was not exercised", test_name);
      end
    end
    report_traffic();
  endtask

  // A's messages wait for credit behind a receiver that never pops, with both ends holding
  // NULLs for far longer than the idle-down time. Keep-alive must keep the link up, and credits
  // owed while A is blocked must go out at once.
  // both ends under a NULL hold and end A out of credit, with one message more than the far end
  // has room for, so that A has replay entries free
  task automatic block_on_credit();
    longint unsigned start;
    msg_t msg;
    null_hold[END_A] = 1'b1;
    null_hold[END_B] = 1'b1;
    sink_percent[END_B] = 0;
    for (int count = 0; count <= RX_DEPTH; count++) begin
      while (!tx_ready[END_A]) begin
        @(posedge clk);
        #1;
      end
      send_one(END_A, msg);
    end
    start = cycle;
    while (!tx_blocked[END_A]) begin
      @(posedge clk);
      if (cycle - start > 200) begin
        $fatal(1, "%s: end A never ran out of credit", test_name);
      end
    end
  endtask

  // end B accepts again, and every message of block_on_credit is delivered without a link-down
  task automatic release_credit();
    sink_percent[END_B] = 100;
    drain(2000);
    expect_no_downs();
    if (board[END_A].delivered != RX_DEPTH + 1) begin
      $fatal(1, "%s: %0d messages from end A, %0d accepted", test_name, board[END_A].delivered,
             accepted[END_A]);
    end
    report_traffic();
  endtask

  task automatic test_hold_credit_blocked();
    longint unsigned start;
    int unsigned nulls_before;
    msg_t msg;
    start_test("link_hold_credit_blocked", 20000);
    for (int e = END_A; e <= END_B; e++) begin
      timing[e].idle_down = 16'd300;
      timing[e].keepalive = 16'd64;
    end
    bring_up();
    block_on_credit();

    // keep-alive alone
    nulls_before = g_end[END_A].u_phy.null_flits;
    wait_cycles(3 * 300);
    expect_no_downs();
    if (!both_active() || !tx_blocked[END_A] || board[END_A].delivered != 0) begin
      $fatal(1, "%s: end A not held for credit throughout", test_name);
    end
    if (g_end[END_A].u_phy.null_flits - nulls_before < 3 * 300 / 64 - 1) begin
      $fatal(1, "%s: %0d keep-alive nulls from end A in %0d cycles", test_name,
             g_end[END_A].u_phy.null_flits - nulls_before, 3 * 300);
    end

    // credits for B's traffic, which A owes while blocked
    clear_hold_counts();
    source_mode[END_B] = MODE_RANDOM;
    source_percent[END_B] = 10;
    wait_cycles(600);
    source_mode[END_B] = MODE_OFF;
    wait_cycles(100);
    expect_no_downs();
    if (!tx_blocked[END_A] || tx_free[END_A] == '0 || board[END_B].delivered < 20) begin
      $fatal(1, "%s: blocked %0d, %0d messages from end B", test_name, tx_blocked[END_A],
             board[END_B].delivered);
    end
    $display("  oldest owed change at blocked end A: %0d cycles", worst_blocked_age[END_A]);
    if (worst_blocked_age[END_A] >= NULL_HOLD_MAX || nulls_under_hold[END_A] == 0) begin
      $fatal(1, "%s: a blocked end held a credit %0d cycles", test_name, worst_blocked_age[END_A]);
    end

    release_credit();
  endtask

  // a message from end B leaves end A owing its acknowledgment
  task automatic owe_ack(output msg_t msg);
    send_one(END_B, msg);
    while (!tx_owed[END_A]) begin
      @(posedge clk);
      #1;
    end
  endtask

  // cycles from an owed acknowledgment at end A to the first beat of its NULL
  task automatic time_owed_null(output int unsigned waited);
    msg_t msg;
    longint unsigned owed_at;
    int unsigned nulls;
    owe_ack(msg);
    owed_at = cycle;
    nulls   = g_end[END_A].u_phy.null_flits;
    while (!(phy_tx_valid[END_A] && phy_tx_ready[END_A] && phy_tx_data[END_A] == '0)) begin
      @(posedge clk);
      #1;
      if (cycle - owed_at > 100) begin
        $fatal(1, "%s: owed NULL never sent", test_name);
      end
    end
    waited = 32'(cycle - owed_at);
    wait_cycles(FLIT_BEATS);
    #1;
    if (g_end[END_A].u_phy.null_flits != nulls + 1) begin
      $fatal(1, "%s: %0d flits taken for the owed NULL", test_name,
             g_end[END_A].u_phy.null_flits - nulls);
    end
  endtask

  // A message that follows an acknowledgment within the hold goes out first and carries it, and
  // an acknowledgment that no message takes waits exactly NULL_HOLD_MAX cycles.
  task automatic test_hold_overdue();
    int unsigned free_wait;
    int unsigned held_wait;
    int unsigned first_beat;
    int unsigned early;
    int unsigned arrival;
    int unsigned nulls;
    msg_t msg;
    start_test("link_hold_overdue", 20000);
    timing[END_A].keepalive = '0;
    timing[END_B].keepalive = '0;
    bring_up();
    wait_cycles(50);

    for (int hold = 0; hold < 2; hold++) begin
      null_hold[END_A] = hold[0];
      for (int sample = 0; sample < 4; sample ++) begin
        owe_ack(msg);
        nulls = g_end[END_A].u_phy.null_flits;
        wait_cycles(2);
        time_message(first_beat, early, arrival);
        wait_cycles(40);
        if (hold != 0 && (first_beat != 2 || g_end[END_A].u_phy.null_flits != nulls)) begin
          $fatal(1, "%s: held: first beat after %0d cycles, %0d nulls", test_name, first_beat,
                 g_end[END_A].u_phy.null_flits - nulls);
        end
        if (hold == 0 && first_beat <= 2) begin
          $fatal(1, "%s: the NULL did not go ahead of the message without the hold", test_name);
        end
        if (tx_free[END_B] != SLOT_W'(REPLAY_DEPTH)) begin
          $fatal(1, "%s: end B not acknowledged", test_name);
        end
      end
    end

    null_hold[END_A] = 1'b0;
    time_owed_null(free_wait);
    wait_cycles(40);
    null_hold[END_A] = 1'b1;
    for (int sample = 0; sample < 4; sample ++) begin
      time_owed_null(held_wait);
      wait_cycles(40);
      $display("  owed NULL after %0d cycles free, %0d held", free_wait, held_wait);
      if (held_wait != free_wait + NULL_HOLD_MAX) begin
        $fatal(1, "%s: held NULL after %0d cycles, free after %0d", test_name, held_wait,
               free_wait);
      end
      if (tx_free[END_B] != SLOT_W'(REPLAY_DEPTH)) begin
        $fatal(1, "%s: end B not acknowledged", test_name);
      end
    end
    drain(500);
    expect_no_downs();
    report_traffic();
  endtask

  // A hold raised in the cycle a NULL falls due lets that NULL start, and a message handed to the
  // link three cycles later still leaves undelayed, two cycles after it is offered. Two cycles
  // of lead are too few, and the NULL then delays the message by a cycle.
  task automatic test_hold_lead();
    int unsigned first_beat;
    int unsigned early;
    int unsigned arrival;
    int unsigned nulls;
    msg_t msg;
    start_test("link_hold_lead", 20000);
    timing[END_A].keepalive = '0;
    timing[END_B].keepalive = '0;
    bring_up();
    wait_cycles(50);

    for (int lead = 3; lead >= 2; lead--) begin
      for (int sample = 0; sample < 4; sample++) begin
        owe_ack(msg);
        nulls = g_end[END_A].u_phy.null_flits;
        null_hold[END_A] = 1'b1;
        wait_cycles(lead);
        time_message(first_beat, early, arrival);
        null_hold[END_A] = 1'b0;
        wait_cycles(40);
        $display("  lead %0d: first beat %0d cycles after the offer", lead, first_beat);
        if (g_end[END_A].u_phy.null_flits != nulls + 1) begin
          $fatal(1, "%s: %0d nulls, expected the one started with the hold", test_name,
                 g_end[END_A].u_phy.null_flits - nulls);
        end
        if (first_beat != ((lead >= 3) ? 2 : 3)) begin
          $fatal(1, "%s: lead %0d: first beat after %0d cycles", test_name, lead, first_beat);
        end
        if (tx_free[END_B] != SLOT_W'(REPLAY_DEPTH)) begin
          $fatal(1, "%s: end B not acknowledged", test_name);
        end
      end
    end
    drain(500);
    expect_no_downs();
    report_traffic();
  endtask

  // Until a port that came up on a TRAIN has received a good non-TRAIN flit it can send no
  // sequenced flit, so a hold must not keep back the NULLs that bring both ends that far. A message
  // offered as the link comes up under a hold at both ends leaves as soon as without the hold, and
  // not NULL_HOLD_MAX cycles later.
  task automatic test_hold_bringup();
    int unsigned worst[2];
    int unsigned first_beat;
    int unsigned early;
    int unsigned arrival;
    start_test("link_hold_bringup", 20000);
    for (int hold = 0; hold < 2; hold++) begin
      worst[hold] = 0;
      for (int round = 0; round < 4; round++) begin
        null_hold[END_A] = hold[0];
        null_hold[END_B] = hold[0];
        bring_up();
        time_message(first_beat, early, arrival);
        worst[hold] = (first_beat > worst[hold]) ? first_beat : worst[hold];
        wait_cycles(50);
        link_up[END_A] = 1'b0;
        link_up[END_B] = 1'b0;
        wait_cycles(50);
      end
    end
    null_hold[END_A] = 1'b0;
    null_hold[END_B] = 1'b0;
    $display("  first beat at most %0d cycles after the offer free, %0d held", worst[0], worst[1]);
    if (worst[1] > worst[0] + 3) begin
      $fatal(1, "%s: first beat after %0d cycles under the hold against %0d", test_name, worst[1],
             worst[0]);
    end
  endtask

  // keep-alive interval of end A in the keep-alive hold tests
  localparam int unsigned HOLD_KEEPALIVE = 40;

  task automatic wait_keepalive_due();
    while (keepalive_due[END_A]) begin
      @(posedge clk);
      #1;
    end
    while (!keepalive_due[END_A]) begin
      @(posedge clk);
      #1;
    end
  endtask

  // An idle end under the hold sends its keep-alive exactly NULL_HOLD_MAX cycles late, and the
  // far end stays up with the least idle-down time that allows. A message offered while the
  // keep-alive is held goes first, and no NULL is sent.
  task automatic test_hold_keepalive();
    int unsigned free_gap;
    int unsigned first_beat;
    int unsigned early;
    int unsigned arrival;
    int unsigned nulls;
    start_test("link_hold_keepalive", 20000);
    timing[END_A].keepalive = 16'(HOLD_KEEPALIVE);
    timing[END_B].idle_down = 16'(HOLD_KEEPALIVE + NULL_HOLD_MAX + 1);
    bring_up();
    wait_cycles(100);

    clear_hold_counts();
    wait_cycles(10 * HOLD_KEEPALIVE);
    free_gap = widest_gap[END_A];
    if (free_gap != HOLD_KEEPALIVE + 1 || narrowest_gap[END_A] != free_gap) begin
      $fatal(1, "%s: keep-alive flits %0d to %0d cycles apart without the hold", test_name,
             narrowest_gap[END_A], free_gap);
    end

    // held for ten idle-down times
    null_hold[END_A] = 1'b1;
    wait_cycles(2 * HOLD_KEEPALIVE);
    clear_hold_counts();
    wait_cycles(10 * (HOLD_KEEPALIVE + NULL_HOLD_MAX + 1));
    $display("  keep-alive every %0d cycles free, every %0d to %0d held", free_gap,
             narrowest_gap[END_A], widest_gap[END_A]);
    if (narrowest_gap[END_A] != free_gap + NULL_HOLD_MAX ||
        widest_gap[END_A] != free_gap + NULL_HOLD_MAX) begin
      $fatal(1, "%s: held keep-alive flits %0d to %0d cycles apart", test_name,
             narrowest_gap[END_A], widest_gap[END_A]);
    end
    expect_no_downs();

    // offered from the cycle the keep-alive falls due to the last cycle it can be held
    for (int unsigned offset = 0; offset + 2 <= NULL_HOLD_MAX; offset++) begin
      wait_keepalive_due();
      wait_cycles(offset);
      #1;
      nulls = g_end[END_A].u_phy.null_flits;
      time_message(first_beat, early, arrival);
      if (first_beat != 2 || g_end[END_A].u_phy.null_flits != nulls) begin
        $fatal(1, "%s: offered %0d cycles into the hold: first beat after %0d, %0d nulls",
               test_name, offset, first_beat, g_end[END_A].u_phy.null_flits - nulls);
      end
    end
    null_hold[END_A] = 1'b0;
    drain(500);
    expect_no_downs();
    report_traffic();
  endtask

  // DR-36: A's messages wait for credit behind a receiver that never pops while both ends hold
  // NULLs. The blocked message must not hold the keep-alive, so the far end stays up for ten
  // idle-down times that are shorter than a held keep-alive would need.
  task automatic test_hold_keepalive_blocked();
    longint unsigned start;
    msg_t msg;
    start_test("link_hold_keepalive_blocked", 20000);
    timing[END_A].keepalive = 16'(HOLD_KEEPALIVE);
    timing[END_B].idle_down = 16'(HOLD_KEEPALIVE + 2);
    bring_up();
    block_on_credit();

    wait_cycles(2 * HOLD_KEEPALIVE);
    clear_hold_counts();
    wait_cycles(10 * (HOLD_KEEPALIVE + 2));
    $display("  blocked end A: keep-alive every %0d to %0d cycles", narrowest_gap[END_A],
             widest_gap[END_A]);
    expect_no_downs();
    if (!both_active() || !tx_blocked[END_A] || board[END_A].delivered != 0) begin
      $fatal(1, "%s: end A not held for credit throughout", test_name);
    end
    if (narrowest_gap[END_A] != HOLD_KEEPALIVE + 1 || widest_gap[END_A] != HOLD_KEEPALIVE + 1) begin
      $fatal(1, "%s: blocked keep-alive flits %0d to %0d cycles apart", test_name,
             narrowest_gap[END_A], widest_gap[END_A]);
    end

    release_credit();
  endtask

  task automatic measure_stream(bit both, int unsigned count);
    longint unsigned start;
    longint unsigned spent;
    int unsigned base;
    source_mode[END_A] = MODE_SATURATE;
    source_mode[END_B] = both ? MODE_SATURATE : MODE_OFF;
    wait_cycles(200);
    base  = board[END_A].delivered;
    start = cycle;
    wait_delivered(END_A, base + count, count * 8);
    spent = cycle - start;
    $display("  %s: %0d flits in %0d cycles, %0.3f cycles per flit",
             both ? "both directions" : "one direction", count, spent, real'(spent) / real'(count));
    if (spent > longint'(count) * FLIT_BEATS + 2) begin
      $fatal(1, "%s: below one flit every %0d cycles", test_name, FLIT_BEATS);
    end
    if (both && (board[END_B].delivered < count / 2)) begin
      $fatal(1, "%s: reverse direction starved", test_name);
    end
  endtask

  task automatic test_streaming();
    start_test("link_streaming", 20000);
    bring_up();
    measure_stream(0, 1000);
    measure_stream(1, 1000);
    drain(1000);
    expect_no_downs();
    report_traffic();
  endtask

  task automatic test_one_way_down();
    longint unsigned start;
    start_test("link_one_way_down", 40000);
    bring_up();
    for (int e = 0; e < ENDS; e++) begin
      source_mode[e] = MODE_RANDOM;
      source_percent[e] = 20;
    end
    wait_cycles(300);

    // corrupted until the sender gives up, then clean: the peer, which has nothing of its own
    // to replay, must go down because it sees training
    source_mode[END_B] = MODE_OFF;
    while (tx_free[END_B] != SLOT_W'(REPLAY_DEPTH)) @(posedge clk);
    g_end[END_A].u_phy.corrupt_all = 1'b1;
    while (down_count[END_A] == 0) @(posedge clk);
    g_end[END_A].u_phy.corrupt_all = 1'b0;
    start = cycle;
    while (down_count[END_B] == 0) begin
      @(posedge clk);
      if (cycle - start > 100) begin
        $fatal(1, "%s: far end still up %0d cycles after the sender went down", test_name,
               cycle - start);
      end
    end
    if (status[END_A].replays != LINK_COUNT_W'(RETRY_LIMIT_RESET)) begin
      $fatal(1, "%s: went down after %0d replays, not %0d", test_name, status[END_A].replays,
             RETRY_LIMIT_RESET);
    end
    wait_active(3000);
    source_mode[END_B] = MODE_RANDOM;
    wait_cycles(500);
    if (down_count[END_A] != 1 || down_count[END_B] != 1) begin
      $fatal(1, "%s: link went down %0d and %0d times", test_name, down_count[END_A],
             down_count[END_B]);
    end

    // corrupted for good: the far end times out on idle
    timing[END_A].idle_down = 16'd400;
    timing[END_B].idle_down = 16'd400;
    g_end[END_A].u_phy.corrupt_all = 1'b1;
    start = cycle;
    while (down_count[END_A] < 2 || down_count[END_B] < 2) begin
      @(posedge clk);
      if (cycle - start > 1200) begin
        $fatal(1, "%s: both ends not down after %0d cycles", test_name, cycle - start);
      end
    end
    if (both_active()) begin
      $fatal(1, "%s: link active through a dead direction", test_name);
    end
    wait_cycles(500);
    g_end[END_A].u_phy.corrupt_all = 1'b0;
    wait_active(3000);
    wait_cycles(500);
    drain(2000);
    if (board[END_A].delivered == 0 || board[END_B].delivered == 0) begin
      $fatal(1, "%s: no traffic", test_name);
    end
    report_traffic();
  endtask

  // the far end owes nothing and has no keep-alive, so it is silent once it is up
  task automatic start_silent(string name, int unsigned budget);
    start_test(name, budget);
    timing[END_A].idle_down = '1;
    timing[END_B].keepalive = '0;
  endtask

  task automatic expect_silent(int unsigned flits);
    if (g_end[END_B].u_phy.flits != flits) begin
      $fatal(1, "%s: end B sent %0d flits while it owed nothing", test_name,
             g_end[END_B].u_phy.flits - flits);
    end
  endtask

  // the longest idle-down time runs out REG_IDLE_DOWN cycles after the last beat, and not before
  task automatic test_idle_down_longest();
    localparam int unsigned IDLE_LONGEST = 2 ** LINK_TIMER_W - 1;
    longint unsigned silent_from;
    int unsigned flits;
    start_silent("link_idle_down_longest", IDLE_LONGEST + 5000);
    bring_up();
    wait_cycles(200);
    silent_from = last_received[END_A];
    flits = g_end[END_B].u_phy.flits;
    while (down_count[END_A] == 0) begin
      @(posedge clk);
      if (cycle - silent_from > IDLE_LONGEST + 4) begin
        $fatal(1, "%s: end A still up %0d cycles after the last beat", test_name,
               cycle - silent_from);
      end
    end
    $display("  end A down %0d cycles after the last beat it received", cycle - silent_from);
    if (cycle - silent_from < IDLE_LONGEST || down_count[END_B] != 0) begin
      $fatal(1, "%s: end A down after %0d cycles, end B down %0d times", test_name,
             cycle - silent_from, down_count[END_B]);
    end
    expect_silent(flits);
    wait_active(3000);
  endtask

  // a keep-alive turned on after more than 65,535 silent cycles is owed at once
  task automatic test_keepalive_after_silence();
    localparam int unsigned KEEPALIVE_LATE = 1000;
    longint unsigned silent_from;
    int unsigned flits;
    flit_beat0_t header;
    start_silent("link_keepalive_after_silence", 2 ** LINK_TIMER_W + 5000);
    // end A's idle-down must not end the silence before end B's count has reached its top
    g_end[END_B].u_phy.delay = 40;
    bring_up();
    wait_cycles(200);
    silent_from = last_sent[END_B];
    flits = g_end[END_B].u_phy.flits;
    while (cycle < silent_from + 2 ** LINK_TIMER_W + 4) @(posedge clk);
    expect_silent(flits);
    if (!both_active()) begin
      $fatal(1, "%s: link not active after the silence", test_name);
    end

    #1;
    timing[END_B].keepalive = 16'(KEEPALIVE_LATE);
    for (int waited = 0; !phy_tx_valid[END_B]; waited++) begin
      @(posedge clk);
      #1;
      if (waited == 4) begin
        $fatal(1, "%s: no keep-alive %0d cycles after it was turned on", test_name, waited);
      end
    end
    header = flit_beat0_t'(phy_tx_data[END_B]);
    if (header.ftype != FLIT_NULL) begin
      $fatal(1, "%s: end B started a flit of type %0d, not a NULL", test_name, header.ftype);
    end
  endtask

  // A flit that never reaches the far end is replayed by the longest replay timer, and the link
  // goes down on a later trigger. Both ends keep exchanging NULLs, so nothing else takes it down.
  task automatic test_replay_timer_longest();
    localparam int unsigned TIMER_LONGEST = 2 ** LINK_TIMER_W - 1;
    longint unsigned trigger_at;
    int unsigned replays;
    msg_t msg;
    start_test("link_replay_timer_longest", 2 * TIMER_LONGEST + 10000);
    timing[END_A].replay_timer = '1;
    timing[END_A].retry_limit = 8'd1;
    bring_up();
    wait_cycles(200);
    g_end[END_A].u_phy.clear_counts();
    g_end[END_A].u_phy.drop_sequenced = 1'b1;
    send_one(END_A, msg);
    trigger_at = cycle;
    replays = 0;
    while (down_count[END_A] == 0) begin
      @(posedge clk);
      if (status[END_A].replays != LINK_COUNT_W'(replays)) begin
        if (cycle - trigger_at < TIMER_LONGEST) begin
          $fatal(1, "%s: replay %0d cycles after the last transmission", test_name,
                 cycle - trigger_at);
        end
        replays++;
        trigger_at = cycle;
      end
      if (cycle - trigger_at > TIMER_LONGEST + 8) begin
        $fatal(1, "%s: no trigger %0d cycles after the last transmission", test_name,
               cycle - trigger_at);
      end
      if (tx_free[END_A] == SLOT_W'(REPLAY_DEPTH) && down_count[END_A] == 0) begin
        $fatal(1, "%s: a flit that never arrived was acknowledged", test_name);
      end
    end
    $display("  %0d replays, down %0d cycles after the last transmission", replays,
             cycle - trigger_at);
    if (cycle - trigger_at < TIMER_LONGEST || replays != 1 || down_count[END_B] != 0) begin
      $fatal(1, "%s: down %0d cycles after %0d replays, end B down %0d times", test_name,
             cycle - trigger_at, replays, down_count[END_B]);
    end
    if (g_end[END_A].u_phy.seq_flits[0] != replays + 1) begin
      $fatal(1, "%s: flit 0 sent %0d times for %0d replays", test_name,
             g_end[END_A].u_phy.seq_flits[0], replays);
    end
    g_end[END_A].u_phy.drop_sequenced = 1'b0;
    wait_active(3000);
    drain(500);
  endtask

  // A flit that never reaches the far end is replayed REG_RETRY_LIMIT times without progress,
  // and the trigger after the last of them takes the link down.
  task automatic test_retry_limit();
    localparam int unsigned RETRY_TIMER = 200;
    localparam int unsigned RETRY_LIMIT = 3;
    msg_t msg;
    start_test("link_retry_limit", 10000);
    timing[END_A].replay_timer = 16'(RETRY_TIMER);
    timing[END_A].retry_limit = 8'(RETRY_LIMIT);
    bring_up();
    wait_cycles(200);
    g_end[END_A].u_phy.clear_counts();
    g_end[END_A].u_phy.drop_sequenced = 1'b1;
    send_one(END_A, msg);
    while (down_count[END_A] == 0) @(posedge clk);
    $display("  down after %0d replays, flit 0 sent %0d times", status[END_A].replays,
             g_end[END_A].u_phy.seq_flits[0]);
    if (status[END_A].replays != LINK_COUNT_W'(RETRY_LIMIT) ||
        g_end[END_A].u_phy.seq_flits[0] != RETRY_LIMIT + 1) begin
      $fatal(1, "%s: down after %0d replays with REG_RETRY_LIMIT %0d", test_name,
             status[END_A].replays, RETRY_LIMIT);
    end
    g_end[END_A].u_phy.drop_sequenced = 1'b0;
    wait_active(3000);
    drain(500);
  endtask

  // cycle of the last restart of end A's replay timer by progress or for want of a cause, and of
  // each replay it counts
  longint unsigned timer_start = 0;
  longint unsigned replay_at[$];

  always @(posedge clk) begin
    if (g_end[END_A].g_single.u_link.u_tx.progress ||
        !g_end[END_A].g_single.u_link.u_tx.timer_run) begin
      timer_start = cycle;
    end
    if (g_end[END_A].g_single.u_link.u_tx.attempt) begin
      replay_at.push_back(cycle);
    end
  end

  function automatic int unsigned sequenced_flits();
    int unsigned total;
    total = 0;
    foreach (g_end[END_A].u_phy.seq_flits[index]) begin
      total += g_end[END_A].u_phy.seq_flits[index];
    end
    return total;
  endfunction

  // End A's link must go down on the trigger after REG_RETRY_LIMIT expiries of its replay timer,
  // none of which resends a flit, the first expiry REG_REPLAY_TIMER + 1 cycles after the timer
  // last started and each later one as long after the one before.
  task automatic expect_empty_expiries_down(string what);
    localparam int unsigned PERIOD = REPLAY_TIMER_RESET + 1;
    localparam int unsigned BOUND = (RETRY_LIMIT_RESET + 1) * PERIOD;
    longint unsigned started;
    int unsigned replays_before;
    int unsigned sent_before;
    int unsigned downs_before;
    int unsigned first;
    replays_before = 32'(status[END_A].replays);
    sent_before = sequenced_flits();
    downs_before = down_count[END_A];
    replay_at.delete();
    started = timer_start;
    while (down_count[END_A] == downs_before) begin
      @(posedge clk);
      if (replay_at.size() == 0) begin
        started = timer_start;
      end
      if (cycle - started > BOUND + 8) begin
        $fatal(1, "%s: %s: end A still up %0d cycles after its replay timer started", test_name,
               what, cycle - started);
      end
    end
    $display("  %s: down %0d cycles after the timer started, %0d replays counted", what,
             cycle - started, 32'(status[END_A].replays) - replays_before);
    if (cycle - started < BOUND) begin
      $fatal(1, "%s: %s: end A down %0d cycles after its timer started, before %0d", test_name,
             what, cycle - started, BOUND);
    end
    if (32'(status[END_A].replays) - replays_before != RETRY_LIMIT_RESET ||
        replay_at.size() != RETRY_LIMIT_RESET) begin
      $fatal(1, "%s: %s: %0d replays counted before the link went down, not %0d", test_name, what,
             32'(status[END_A].replays) - replays_before, RETRY_LIMIT_RESET);
    end
    first = 32'(replay_at[0] - started);
    if (first < PERIOD - 1 || first > PERIOD + 1) begin
      $fatal(1, "%s: %s: first expiry %0d cycles after the timer started, not %0d", test_name,
             what, first, PERIOD);
    end
    for (int index = 1; index < replay_at.size(); index++) begin
      if (replay_at[index] - replay_at[index-1] != PERIOD) begin
        $fatal(1, "%s: %s: expiries %0d cycles apart, not %0d", test_name, what,
               replay_at[index] - replay_at[index-1], PERIOD);
      end
    end
    if (sequenced_flits() != sent_before) begin
      $fatal(1, "%s: %s: %0d sequenced flits sent with none outstanding", test_name, what,
             sequenced_flits() - sent_before);
    end
  endtask

  // End B acknowledges every flit but frees no receive entry for three times the longest
  // link-down bound of the replay timer and for longer than the idle-down time, as a hub does
  // whose fan-out waits for another port. End A's store fills with flits that wait for credit, and
  // the link must stay up with no replay counted. A phy that takes no beat must take it down.
  task automatic test_credit_kept();
    localparam int unsigned BOUND = (RETRY_LIMIT_RESET + 1) * (REPLAY_TIMER_RESET + 1);
    localparam int unsigned HOLD = 3 * BOUND + IDLE_DOWN_RESET;
    msg_t msg;
    int unsigned downs_before;
    int unsigned replays_before;
    start_test("link_credit_kept", 40000);
    bring_up();
    wait_cycles(200);
    sink_percent[END_B] = 0;
    source_mode[END_A] = MODE_SATURATE;
    while (!tx_blocked[END_A] || tx_ready[END_A]) @(posedge clk);
    wait_cycles(100);
    replays_before = 32'(status[END_A].replays);
    for (int count = 0; count < HOLD; count++) begin
      @(posedge clk);
      if (tx_ready[END_A] || status[END_A].state != LINK_ACTIVE) begin
        $fatal(1, "%s: end A %s after %0d cycles of kept credits", test_name,
               tx_ready[END_A] ? "took a flit" : "left ACTIVE", count);
      end
    end
    expect_no_downs();
    if (32'(status[END_A].replays) != replays_before || board[END_A].delivered != 0) begin
      $fatal(1, "%s: %0d replays counted and %0d flits delivered while end B kept its credits",
             test_name, 32'(status[END_A].replays) - replays_before, board[END_A].delivered);
    end
    source_mode[END_A] = MODE_OFF;
    sink_percent[END_B] = 100;
    drain(2000);
    expect_no_downs();
    if (board[END_A].delivered != accepted[END_A]) begin
      $fatal(1, "%s: %0d of %0d messages delivered after the credits came back", test_name,
             board[END_A].delivered, accepted[END_A]);
    end
    $display("  credits kept %0d cycles, link up, %0d flits delivered after", HOLD,
             board[END_A].delivered);

    // the phy of end A stops while a NULL is on the wire, with messages queued behind it
    timing[END_A].keepalive = 16'd16;
    wait_cycles(100);
    forever begin
      flit_beat0_t header;
      @(posedge clk);
      header = flit_beat0_t'(phy_tx_data[END_A]);
      if (phy_tx_valid[END_A] && phy_tx_ready[END_A] && (header.ftype == FLIT_NULL) &&
          (g_end[END_A].g_single.u_link.u_tx.beat_index_q == FLIT_HEADER_BEAT)) begin
        break;
      end
    end
    #1;
    g_end[END_A].u_phy.ready_percent = 0;
    wait_cycles(4);
    if (!phy_tx_valid[END_A] || phy_tx_ready[END_A]) begin
      $fatal(1, "%s: no NULL held at the phy of end A", test_name);
    end
    send_one(END_A, msg);
    send_one(END_A, msg);
    expect_empty_expiries_down("phy stuck");
    g_end[END_A].u_phy.ready_percent = 100;
    wait_active(3000);
    drain(2000);

    // One beat taken by the phy ends the run of expiries counted before it. The phy stops again
    // after REG_RETRY_LIMIT - 1 expiries, takes one beat, and end A must then count
    // REG_RETRY_LIMIT more before going down.
    wait_cycles(100);
    #1;
    g_end[END_A].u_phy.ready_percent = 0;
    downs_before = down_count[END_A];
    replays_before = 32'(status[END_A].replays);
    while (32'(status[END_A].replays) - replays_before < RETRY_LIMIT_RESET - 1) begin
      @(posedge clk);
      if (down_count[END_A] != downs_before) begin
        $fatal(1, "%s: end A down before its phy took a beat again", test_name);
      end
    end
    wait_cycles(2);
    if (!phy_tx_valid[END_A] || g_end[END_A].g_single.u_link.u_tx.outstanding != '0) begin
      $fatal(1, "%s: no beat waiting at the phy, or a flit outstanding, before the one beat",
             test_name);
    end
    #1;
    g_end[END_A].u_phy.ready_percent = 100;
    @(posedge clk);
    #1;
    g_end[END_A].u_phy.ready_percent = 0;
    expect_empty_expiries_down("phy stuck after one beat");
    g_end[END_A].u_phy.ready_percent = 100;
    wait_active(3000);
    drain(2000);
    report_traffic();
  endtask

  task automatic retrain_and_access(int unsigned which, bit by_reset, int unsigned length);
    int unsigned down_before;
    down_before = down_count[which];
    if (by_reset) begin
      rst_n[which] = 1'b0;
    end else begin
      retrain[which] = 1'b1;
    end
    wait_cycles(length);
    #1;
    rst_n[which] = 1'b1;
    retrain[which] = 1'b0;
    source_mode[which] = MODE_OFF;
    tx_msg[which] = random_msg(which);
    tx_valid[which] = 1'b1;
    #1;
    // first cycle after the end of the retrain or reset
    if (!tx_ready[which] || tx_free[which] != 0 || rx_valid[which]) begin
      $fatal(1, "%s: port %0d not idle after retrain (ready %0d free %0d rx %0d)", test_name,
             which, tx_ready[which], tx_free[which], rx_valid[which]);
    end
    @(posedge clk);
    #1;
    tx_valid[which] = 1'b0;
    if (!by_reset && down_count[which] != down_before + 1) begin
      $fatal(1, "%s: retrain gave %0d down pulses", test_name, down_count[which] - down_before);
    end
    wait_active(3000);
    source_mode[which] = MODE_RANDOM;
  endtask

  task automatic test_retrain();
    int unsigned base_a;
    int unsigned base_b;
    start_test("link_retrain", 60000);
    bring_up();
    for (int e = 0; e < ENDS; e++) begin
      source_mode[e] = MODE_RANDOM;
      source_percent[e] = 40;
      sink_percent[e] = 60;
    end
    for (int round = 0; round < 8; round++) begin
      wait_cycles($urandom_range(100, 600));
      retrain_and_access(round % 2, round >= 4, (round % 4 < 2) ? 1 : $urandom_range(2, 30));
      base_a = board[END_A].delivered;
      base_b = board[END_B].delivered;
      wait_delivered(END_A, base_a + 20, 3000);
      wait_delivered(END_B, base_b + 20, 3000);
    end
    drain(2000);
    if (offered_inactive[END_A] + offered_inactive[END_B] < 8) begin
      $fatal(1, "%s: accesses after the retrain were not offered", test_name);
    end
    report_traffic();
  endtask

  // sessions: a message accepted before its sender went down must not be delivered in a
  // session that the receiver started after that link-down
  longint unsigned active_since[ENDS];
  longint unsigned accept_cycle[ENDS][int unsigned];
  longint unsigned down_cycles[ENDS][$];
  bit check_sessions = 1'b0;
  int unsigned stale_checked = 0;

  always @(posedge clk) begin
    for (int e = 0; e < ENDS; e++) begin
      if (status[e].state == LINK_ACTIVE && status_seen[e].state != LINK_ACTIVE) begin
        active_since[e] = cycle;
      end
      if (down[e] && rst_n[e]) begin
        down_cycles[e].push_back(cycle);
      end
      if (tx_valid[e] && tx_ready[e] && status[e].state == LINK_ACTIVE) begin
        accept_cycle[e][board[e].id_of(tx_msg[e])] = cycle;
      end
      if (check_sessions && delivered_now[e]) begin
        int unsigned id;
        int unsigned sender;
        sender = PARTNER[e];
        id = board[sender].id_of(rx_msg[e]);
        stale_checked++;
        foreach (down_cycles[sender][index]) begin
          if (down_cycles[sender][index] > accept_cycle[sender][id] &&
              down_cycles[sender][index] < active_since[e]) begin
            $fatal(1, "%s: message %0d of a session that ended at cycle %0d delivered in a session from cycle %0d",
                   test_name, id, down_cycles[sender][index], active_since[e]);
          end
        end
      end
    end
  end

  // B comes up first, because its receive wire is short, and sends into a long wire to A.
  // B then retrains before A has heard anything but B's TRAINs, so the flits of B's abandoned
  // session reach A while A, aligned, still trains.
  task automatic test_stale_session();
    int unsigned waited;
    start_test("link_stale_session", 40000);
    for (int e = 0; e < ENDS; e++) begin
      down_cycles[e].delete();
      accept_cycle[e].delete();
      active_since[e] = 0;
    end
    check_sessions = 1'b1;
    stale_checked = 0;
    g_end[END_B].u_phy.delay = 60;
    source_mode[END_B] = MODE_SATURATE;
    link_up[END_A] = 1'b1;
    link_up[END_B] = 1'b1;
    waited = 0;
    while (status[END_B].state != LINK_ACTIVE) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        $fatal(1, "%s: end B not active", test_name);
      end
    end
    if (status[END_A].state == LINK_ACTIVE) begin
      $fatal(1, "%s: end A came up first, so the case is not reached", test_name);
    end
    wait_cycles(12);
    retrain[END_B] = 1'b1;
    wait_cycles(2);
    retrain[END_B] = 1'b0;
    source_mode[END_B] = MODE_OFF;
    wait_cycles(300);
    wait_active(3000);
    random_both(30);
    wait_cycles(600);
    drain(2000);
    if (!both_active() || board[END_A].delivered == 0 || board[END_B].delivered == 0) begin
      $fatal(1, "%s: no traffic after the second bring-up", test_name);
    end
    check_sessions = 1'b0;
    $display("  %0d deliveries checked against the sessions, downs %0d %0d", stale_checked,
             down_count[END_A], down_count[END_B]);
    report_traffic();
  endtask

  // early heads: end A sends, end B claims every early head it is offered
  task automatic early_start(string name, int unsigned budget);
    start_test(name, budget);
    timing[END_A].keepalive = '0;
    timing[END_B].keepalive = '0;
    bring_up();
    claim_percent[END_B] = 100;
    wait_cycles(20);
  endtask

  task automatic send_one(int unsigned sender, output msg_t msg);
    msg = random_msg(sender);
    #1;
    tx_msg[sender]   = msg;
    tx_valid[sender] = 1'b1;
    @(posedge clk);
    while (!tx_ready[sender]) @(posedge clk);
    #1;
    tx_valid[sender] = 1'b0;
  endtask

  task automatic expect_claims(int unsigned claimed, int unsigned committed, int unsigned lapsed,
                               int unsigned delivered);
    if (claims[END_B] != claimed || commits[END_B] != committed || lapses[END_B] != lapsed ||
        board[END_A].delivered != delivered) begin
      $fatal(1, "%s: %0d claims, %0d commits, %0d lapses, %0d delivered (expected %0d %0d %0d %0d)",
             test_name, claims[END_B], commits[END_B], lapses[END_B], board[END_A].delivered,
             claimed, committed, lapsed, delivered);
    end
  endtask

  // every claim made the cycle after the header beat commits, with the whole operand
  task automatic test_early_commit();
    msg_t msg;
    early_start("link_early_commit", 20000);
    for (int unsigned count = 1; count <= 20; count++) begin
      send_one(END_A, msg);
      wait_cycles(40);
      expect_claims(count, count, 0, count);
      if (last_commit[END_B].operand != msg.operand || last_commit[END_B].group != msg.group) begin
        $fatal(1, "%s: commit %0d carries another message", test_name, count);
      end
    end
    // back to back, each claimed as soon as the store is empty
    source_mode[END_A] = MODE_SATURATE;
    wait_cycles(400);
    drain(500);
    expect_no_downs();
    if (commits[END_B] < 40 || lapses[END_B] != 0 || board[END_A].lost != 0) begin
      $fatal(1, "%s: streaming gave %0d commits and %0d lapses", test_name, commits[END_B],
             lapses[END_B]);
    end
    $display("  %0d claims, %0d commits, %0d delivered whole", claims[END_B], commits[END_B],
             board[END_A].delivered - commits[END_B]);
  endtask

  // a claimed flit fails its crc: the claim lapses, a NAK goes back and the replay is delivered once
  task automatic test_early_bad_crc();
    msg_t msg;
    early_start("link_early_bad_crc", 10000);
    g_end[END_B].u_phy.clear_counts();
    g_end[END_A].u_phy.corrupt_next_seq = 1'b1;
    send_one(END_A, msg);
    wait_cycles(200);
    expect_claims(2, 1, 1, 1);
    if (g_end[END_B].u_phy.nak_flits == 0 || status[END_B].crc_errors != 1 ||
        status[END_A].replays == 0) begin
      $fatal(1, "%s: %0d NAKs, %0d crc errors, %0d replays", test_name,
             g_end[END_B].u_phy.nak_flits, status[END_B].crc_errors, status[END_A].replays);
    end
    drain(500);
    expect_no_downs();
  endtask

  // the header beat of a claimed flit is corrupted, so the claim saw a wrong group; the claim
  // lapses and the replay is delivered once with the right header
  task automatic test_early_bad_header();
    msg_t msg;
    early_start("link_early_bad_header", 10000);
    g_end[END_A].u_phy.corrupt_next_header = 1'b1;
    send_one(END_A, msg);
    while (claims[END_B] == 0) @(posedge clk);
    #1;
    if (claim_header[END_B].group == msg.group) begin
      $fatal(1, "%s: the claimed header was not corrupted", test_name);
    end
    wait_cycles(200);
    expect_claims(2, 1, 1, 1);
    if (last_commit[END_B].group != msg.group || status[END_B].crc_errors != 1) begin
      $fatal(1, "%s: committed group %0x, sent %0x, crc errors %0d", test_name,
             last_commit[END_B].group, msg.group, status[END_B].crc_errors);
    end
    drain(500);
    expect_no_downs();
  endtask

  // the transmitter stalls after the header beat, so the rest of the flit arrives after the
  // decision cycle; the flit is then delivered once as an ordinary head, never offered early again
  task automatic test_early_stall();
    msg_t msg;
    early_start("link_early_stall", 10000);
    for (int unsigned count = 1; count <= 4; count++) begin
      g_end[END_A].u_phy.stall_next_seq = 2 + count;
      send_one(END_A, msg);
      wait_cycles(80);
      expect_claims(count, 0, count, count);
    end
    if (status[END_B].crc_errors != 0 || status[END_A].replays != 0) begin
      $fatal(1, "%s: a stalled flit was not received whole", test_name);
    end
    drain(500);
    expect_no_downs();
  endtask

  // the receiving end goes down between a claim and its decision, by loss of link-up or by a
  // retrain, so nothing is delivered
  task automatic test_early_down();
    msg_t msg;
    early_start("link_early_down", 20000);
    for (int unsigned round = 0; round < 6; round++) begin
      send_one(END_A, msg);
      // the first or the second cycle after the claim, the decision being in the third
      do begin
        @(posedge clk);
        #1;
      end while (claim_wait[END_B] != RX_EARLY_LAG);
      if (round % 3 == 2) begin
        @(posedge clk);
        #1;
      end
      if (round % 2 == 0) begin
        link_up[END_B] = 1'b0;
      end else begin
        retrain[END_B] = 1'b1;
      end
      wait_cycles(8);
      expect_claims(round + 1, 0, round + 1, 0);
      if (down_count[END_B] != round + 1) begin
        $fatal(1, "%s: end B went down %0d times", test_name, down_count[END_B]);
      end
      #1;
      link_up[END_B] = 1'b1;
      retrain[END_B] = 1'b0;
      wait_active(3000);
      wait_cycles(20);
    end
    drain(500);
    if (board[END_A].lost != 6) begin
      $fatal(1, "%s: %0d messages lost, 6 expected", test_name, board[END_A].lost);
    end
  endtask

  // random traffic both ways with random claims against the scoreboard
  task automatic test_early_random();
    start_test("link_early_random", 60000);
    g_end[END_A].u_phy.corrupt_per_mille = 20;
    g_end[END_A].u_phy.drop_flit_per_mille = 10;
    g_end[END_A].u_phy.ready_percent = 80;
    g_end[END_B].u_phy.corrupt_per_mille = 20;
    g_end[END_B].u_phy.drop_flit_per_mille = 10;
    g_end[END_B].u_phy.ready_percent = 80;
    bring_up();
    for (int phase = 0; phase < 8; phase++) begin
      for (int e = END_A; e <= END_B; e++) begin
        source_mode[e] = MODE_RANDOM;
        source_percent[e] = $urandom_range(5, 40);
        sink_percent[e] = $urandom_range(20, 100);
        claim_percent[e] = $urandom_range(10, 100);
      end
      for (int step = 0; step < 20; step++) begin
        if ($urandom_range(1) == 0) begin
          g_end[END_A].u_phy.stall_next_seq = $urandom_range(1, 6);
        end else begin
          g_end[END_B].u_phy.stall_next_seq = $urandom_range(1, 6);
        end
        wait_cycles(100);
      end
    end
    drain(5000);
    expect_no_downs();
    for (int e = END_A; e <= END_B; e++) begin
      if (commits[e] < 100 || lapses[e] == 0 || board[PARTNER[e]].delivered <= commits[e]) begin
        $fatal(1, "%s: end %0d made %0d commits and %0d lapses out of %0d deliveries", test_name,
               e, commits[e], lapses[e], board[PARTNER[e]].delivered);
      end
      $display("  end %0d: %0d early heads, %0d claims, %0d commits, %0d lapses", e,
               early_heads[e], claims[e], commits[e], lapses[e]);
    end
    report_traffic();
  endtask

  // the header beat of a message, with the sequence number left out
  function automatic flit_beat0_t header_of(msg_t msg);
    flit_beat0_t header;
    header = '0;
    header.ftype = msg.ftype;
    header.group = msg.group;
    header.sense = msg.sense;
    header.epoch = msg.epoch;
    header.op = fold_op(op_fold_fmt(msg.op));
    header.operand_lo = msg.operand[FLIT_OPERAND_LO_W-1:0];
    return header;
  endfunction

  // offer one message and time its header beat on the wire, its early head and its whole head at
  // the far end
  task automatic time_message(output int unsigned first_beat, output int unsigned early,
                              output int unsigned arrival);
    longint unsigned offered;
    msg_t msg;
    flit_beat0_t header;
    msg = random_msg(END_A);
    #1;
    tx_msg[END_A] = msg;
    tx_valid[END_A] = 1'b1;
    offered = cycle;
    @(posedge clk);
    #1;
    tx_valid[END_A] = 1'b0;
    first_beat = 0;
    while (first_beat == 0) begin
      header = flit_beat0_t'(phy_tx_data[END_A]);
      header.seq = '0;
      if (phy_tx_valid[END_A] && header == header_of(msg)) begin
        first_beat = 32'(cycle - offered);
      end
      @(posedge clk);
      #1;
      if (cycle - offered > 100) begin
        $fatal(1, "%s: message never sent", test_name);
      end
    end
    early = 0;
    while (!rx_valid[END_B] || rx_early[END_B]) begin
      if (early == 0 && rx_valid[END_B] && rx_early[END_B]) begin
        early = 32'(cycle - offered);
        if (header_of(rx_msg[END_B]) != header_of(msg)) begin
          $fatal(1, "%s: early head shows another header", test_name);
        end
      end
      @(posedge clk);
      #1;
      if (cycle - offered > 200) begin
        $fatal(1, "%s: message never arrived", test_name);
      end
    end
    arrival = 32'(cycle - offered);
    wait_cycles(1);
  endtask

  task automatic test_latency();
    int unsigned first_beat;
    int unsigned early;
    int unsigned arrival;
    int unsigned worst;
    start_test("link_latency", 20000);
    timing[END_A].keepalive = '0;
    timing[END_B].keepalive = '0;
    bring_up();
    for (int sample = 0; sample < 8; sample ++) begin
      wait_cycles(60);
      time_message(first_beat, early, arrival);
      // offered in cycle 0: beats in 2..5, header beat at the far end in 10 and the crc beat in
      // 13, so the early head shows in 11 and the whole head in 14
      if (first_beat != 2 || early != 2 + 8 + 1 || arrival != 2 + FLIT_BEATS - 1 + 8 + 1) begin
        $fatal(1, "%s: first beat after %0d cycles, early head after %0d, whole head after %0d",
               test_name, first_beat, early, arrival);
      end
    end
    $display("  idle link: first beat 2 cycles after tx_valid, early head 1 cycle after the header",
             " beat, whole head 1 cycle after the crc beat");

    // with keep-alive nulls on the wire a message waits for at most one flit
    timing[END_A].keepalive = 16'd3;
    worst = 0;
    for (int sample = 0; sample < 40; sample ++) begin
      wait_cycles($urandom_range(20, 40));
      #1;
      time_message(first_beat, early, arrival);
      if (first_beat > worst) begin
        worst = first_beat;
      end
      if (first_beat > 2 + FLIT_BEATS - 1) begin
        $fatal(1, "%s: a null delayed the first beat to %0d cycles", test_name, first_beat);
      end
    end
    $display("  with keep-alive nulls: first beat at most %0d cycles after tx_valid", worst);
    drain(500);
    expect_no_downs();
  endtask

  function automatic bit pair_active(int unsigned port);
    return status[END_PRIMARY+port].state == LINK_ACTIVE &&
        status[END_PRIMARY_PEER+port].state == LINK_ACTIVE;
  endfunction

  task automatic wait_pair_active(int unsigned port, int unsigned limit);
    for (int waited = 0; !pair_active(port); waited++) begin
      @(posedge clk);
      if (waited > limit) begin
        $fatal(1, "%s: pair port %0d not active", test_name, port);
      end
    end
  endtask

  // in the cycle of a route change the port that loses the route still takes and frees entries,
  // which its retrain discards, but it no longer delivers
  task automatic check_unrouted(int unsigned port);
    if (rx_valid[END_PRIMARY+port] || (!u_pair.routed[port] &&
        (!tx_ready[END_PRIMARY+port] || tx_free[END_PRIMARY+port] != 0))) begin
      $fatal(1, "%s: unrouted port %0d carries traffic", test_name, port);
    end
  endtask

  // traffic on the primary, loss of the primary, traffic on the backup, and back
  task automatic test_pair_failover();
    int unsigned base;
    start_test("link_pair_failover", 60000);
    for (int e = END_PRIMARY; e < ENDS; e++) begin
      link_up[e] = 1'b1;
    end
    g_end[2].u_phy.corrupt_per_mille = 10;
    g_end[4].u_phy.corrupt_per_mille = 10;
    g_end[3].u_phy.corrupt_per_mille = 10;
    g_end[5].u_phy.corrupt_per_mille = 10;
    wait_pair_active(0, 3000);
    wait_pair_active(1, 3000);
    source_mode[END_PRIMARY] = MODE_RANDOM;
    source_mode[END_PRIMARY_PEER] = MODE_RANDOM;
    source_percent[END_PRIMARY] = 30;
    source_percent[END_PRIMARY_PEER] = 30;
    // the backup is active but carries only nulls, and drops what it is offered
    source_mode[END_BACKUP] = MODE_RANDOM;
    source_percent[END_BACKUP] = 5;
    for (int waited = 0; waited < 2000; waited++) begin
      @(posedge clk);
      check_unrouted(1);
    end
    source_mode[END_BACKUP] = MODE_OFF;
    if (board[END_PRIMARY].delivered < 100 || board[END_PRIMARY_PEER].delivered < 100 ||
        offered_inactive[END_BACKUP] == 0 || downs[2] != 0) begin
      $fatal(1, "%s: primary traffic %0d %0d, backup offers %0d, backup downs %0d", test_name,
             board[END_PRIMARY].delivered, board[END_PRIMARY_PEER].delivered,
             offered_inactive[END_BACKUP], downs[2]);
    end

    // failover: the primary loses link-up and the route moves to the backup
    link_up[END_PRIMARY] = 1'b0;
    while (down_count[END_PRIMARY] == 0) @(posedge clk);
    wait_cycles(3);
    move_route(1'b1);
    source_mode[END_BACKUP] = MODE_RANDOM;
    source_mode[END_BACKUP_PEER] = MODE_RANDOM;
    source_percent[END_BACKUP] = 30;
    source_percent[END_BACKUP_PEER] = 30;
    source_mode[END_PRIMARY] = MODE_RANDOM;
    source_percent[END_PRIMARY] = 5;
    base = board[END_BACKUP].delivered;
    for (int waited = 0; waited < 2000; waited++) begin
      @(posedge clk);
      check_unrouted(0);
    end
    source_mode[END_PRIMARY] = MODE_OFF;
    wait_delivered(END_BACKUP, base + 100, 4000);
    // the backup is retrained when it takes the route, which its own end does not report as a loss
    if (down_count[END_BACKUP] != 0 || down_count[END_BACKUP_PEER] != 1) begin
      $fatal(1, "%s: failover gave %0d down pulses at the backup and %0d at its far end",
             test_name, down_count[END_BACKUP], down_count[END_BACKUP_PEER]);
    end

    // the route moves back while the backup is busy, which takes the backup down
    link_up[END_PRIMARY] = 1'b1;
    wait_pair_active(0, 3000);
    move_route(1'b0);
    wait_cycles(3);
    if (down_count[END_BACKUP] != 1) begin
      $fatal(1, "%s: backup not taken down when it lost the route", test_name);
    end
    source_mode[END_BACKUP] = MODE_OFF;
    source_mode[END_BACKUP_PEER] = MODE_OFF;
    wait_pair_active(1, 3000);
    source_mode[END_PRIMARY] = MODE_RANDOM;
    source_percent[END_PRIMARY] = 30;
    base = board[END_PRIMARY].delivered;
    wait_delivered(END_PRIMARY, base + 100, 4000);
    drain(3000);
    $display("  primary %0d/%0d delivered, backup %0d/%0d, lost %0d %0d %0d %0d",
             board[END_PRIMARY].delivered, board[END_PRIMARY_PEER].delivered,
             board[END_BACKUP].delivered, board[END_BACKUP_PEER].delivered, board[END_PRIMARY].lost,
             board[END_PRIMARY_PEER].lost, board[END_BACKUP].lost, board[END_BACKUP_PEER].lost);
  endtask

  // route changes with flits in flight on both ports of the pair
  bit pair_watch = 1'b0;
  longint unsigned route_moved = 0;
  int unsigned wire_base = 0;

  task automatic move_route(logic value);
    int unsigned gaining;
    #1;
    gaining = END_PRIMARY + int'(value);
    stale_below[PARTNER[gaining]] = next_id[PARTNER[gaining]];
    route = value;
    route_moved = cycle;
  endtask

  // sequenced and NAK flits put on the wire by a pair port, poisoned ones excluded
  function automatic int unsigned wire_flits(logic port);
    int unsigned total;
    total = 0;
    for (int number = 0; number < 16; number++) begin
      total += port ? g_end[3].u_phy.seq_flits[number] : g_end[2].u_phy.seq_flits[number];
    end
    if (port) begin
      return total - g_end[3].u_phy.poisoned + g_end[3].u_phy.nak_flits;
    end
    return total - g_end[2].u_phy.poisoned + g_end[2].u_phy.nak_flits;
  endfunction

  // the port off the route delivers nothing and, once the flit on the wire at the change is out,
  // sends only TRAIN and NULL
  always @(posedge clk) begin
    if (pair_watch) begin
      check_unrouted(int'(!route));
      if (cycle == route_moved + 16) begin
        wire_base = wire_flits(!route);
      end else if (cycle > route_moved + 16 && wire_flits(!route) != wire_base) begin
        $fatal(1, "%s: port %0d off the route sent a sequenced or NAK flit", test_name, !route);
      end
    end
  end

  // the routed port carries traffic both ways, and the far end of the other port keeps sending
  // sequenced flits at it
  task automatic pair_sources();
    int unsigned routed_end;
    int unsigned other_end;
    routed_end = END_PRIMARY + int'(route);
    other_end = END_PRIMARY + int'(!route);
    source_mode[routed_end] = MODE_RANDOM;
    source_mode[PARTNER[routed_end]] = MODE_RANDOM;
    source_mode[other_end] = MODE_RANDOM;
    source_mode[PARTNER[other_end]] = MODE_RANDOM;
    source_percent[routed_end] = 30;
    source_percent[PARTNER[routed_end]] = 30;
    source_percent[other_end] = 5;
    source_percent[PARTNER[other_end]] = 20;
  endtask

  task automatic pair_start(string name, int unsigned budget);
    start_test(name, budget);
    for (int e = END_PRIMARY; e < ENDS; e++) begin
      link_up[e] = 1'b1;
    end
    g_end[2].u_phy.corrupt_per_mille = 5;
    g_end[3].u_phy.corrupt_per_mille = 5;
    g_end[4].u_phy.corrupt_per_mille = 5;
    g_end[5].u_phy.corrupt_per_mille = 5;
    wait_pair_active(0, 3000);
    wait_pair_active(1, 3000);
    route_moved = cycle;
    pair_watch  = 1'b1;
    pair_sources();
  endtask

  // both directions of the routed port deliver again after a change
  task automatic pair_progress(int unsigned count);
    int unsigned routed_end;
    int unsigned base_out;
    int unsigned base_in;
    routed_end = END_PRIMARY + int'(route);
    base_out = board[routed_end].delivered;
    base_in = board[PARTNER[routed_end]].delivered;
    wait_pair_active(int'(route), 4000);
    wait_delivered(routed_end, base_out + count, 4000);
    wait_delivered(PARTNER[routed_end], base_in + count, 4000);
  endtask

  // flits sent at the port off the route are never delivered, so stop them and wait until a
  // link-down has retired them, then empty the routed port
  task automatic pair_finish();
    int unsigned far_end;
    bit settled;
    far_end = PARTNER[END_PRIMARY+int'(!route)];
    source_mode[far_end] = MODE_OFF;
    settled = 1'b0;
    for (int waited = 0; !settled; waited++) begin
      @(posedge clk);
      settled = 1'b1;
      foreach (board[far_end].mark[index]) begin
        if (board[far_end].mark[index] >= downs[LINK_OF[far_end]]) begin
          settled = 1'b0;
        end
      end
      if (waited > 5000) begin
        $fatal(1, "%s: flits sent at the unrouted port were never retired", test_name);
      end
    end
    drain(3000);
    pair_watch = 1'b0;
    if (accepted[END_PRIMARY_PEER] == 0 || accepted[END_BACKUP_PEER] == 0) begin
      $fatal(1, "%s: a far end never sent at its port", test_name);
    end
    $display("  delivered primary %0d/%0d, backup %0d/%0d, downs %0d %0d %0d %0d",
             board[END_PRIMARY].delivered, board[END_PRIMARY_PEER].delivered,
             board[END_BACKUP].delivered, board[END_BACKUP_PEER].delivered, down_count[END_PRIMARY],
             down_count[END_PRIMARY_PEER], down_count[END_BACKUP], down_count[END_BACKUP_PEER]);
  endtask

  // the routed port loses link-up in mid-traffic and the route moves to the other port, while
  // the far end of that port is sending sequenced flits at it
  task automatic test_pair_route_failover();
    int unsigned lost;
    int unsigned downs_before;
    pair_start("link_pair_route_failover", 120000);
    for (int step = 0; step < 6; step++) begin
      pair_progress(20);
      wait_cycles($urandom_range(0, 200));
      lost = END_PRIMARY + int'(route);
      downs_before = down_count[lost];
      link_up[lost] = 1'b0;
      while (down_count[lost] == downs_before) @(posedge clk);
      wait_cycles($urandom_range(0, 30));
      move_route(!route);
      pair_sources();
      wait_cycles($urandom_range(50, 200));
      link_up[lost] = 1'b1;
    end
    pair_progress(20);
    pair_finish();
  endtask

  // software moves the route back and forth while both ports are up
  task automatic test_pair_route_software();
    pair_start("link_pair_route_software", 150000);
    for (int step = 0; step < 12; step++) begin
      pair_progress(20);
      wait_cycles($urandom_range(0, 300));
      move_route(!route);
      pair_sources();
    end
    pair_progress(20);
    pair_finish();
  endtask

  // route changes while the pair ends claim early heads
  task automatic test_pair_early();
    pair_start("link_pair_early", 150000);
    for (int e = END_PRIMARY; e < ENDS; e++) begin
      claim_percent[e] = 60;
    end
    for (int step = 0; step < 12; step++) begin
      pair_progress(20);
      wait_cycles($urandom_range(0, 300));
      move_route(!route);
      pair_sources();
    end
    pair_progress(20);
    pair_finish();
    if (commits[END_PRIMARY] == 0 || commits[END_BACKUP] == 0 || lapses[END_PRIMARY] +
        lapses[END_BACKUP] == 0) begin
      $fatal(1, "%s: commits %0d %0d, lapses %0d %0d", test_name, commits[END_PRIMARY],
             commits[END_BACKUP], lapses[END_PRIMARY], lapses[END_BACKUP]);
    end
    $display("  pair commits %0d %0d, lapses %0d %0d", commits[END_PRIMARY], commits[END_BACKUP],
             lapses[END_PRIMARY], lapses[END_BACKUP]);
  endtask

  initial begin
    string list[$];
    crc_valid = 1'b0;
    crc_start = 1'b0;
    crc_data  = '0;
    for (int e = 0; e < ENDS; e++) begin
      board[e] = new($sformatf("%0d->%0d", e, PARTNER[e]));
    end
    // a falling edge is needed to reset the asynchronous flops from their random start values
    for (int e = 0; e < ENDS; e++) begin
      rst_n[e] = 1'b1;
    end
    #1;
    for (int e = 0; e < ENDS; e++) begin
      next_id[e] = 0;
      rst_n[e]   = 1'b0;
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "all";
    end
    if (test_name == "all") begin
      list = '{
          "crc",
          "link_random",
          "link_dup_ack",
          "link_first_flit_corrupt",
          "bringup_corrupt_train",
          "link_both_saturated",
          "link_both_saturated_hold",
          "link_hold_credit_blocked",
          "link_hold_overdue",
          "link_hold_lead",
          "link_hold_bringup",
          "link_hold_keepalive",
          "link_hold_keepalive_blocked",
          "link_streaming",
          "link_one_way_down",
          "link_idle_down_longest",
          "link_keepalive_after_silence",
          "link_replay_timer_longest",
          "link_retry_limit",
          "link_credit_kept",
          "link_retrain",
          "link_latency",
          "link_pair_failover",
          "link_pair_route_failover",
          "link_pair_route_software",
          "link_stale_session",
          "link_early_commit",
          "link_early_bad_crc",
          "link_early_bad_header",
          "link_early_stall",
          "link_early_down",
          "link_early_random",
          "link_pair_early"
      };
    end else begin
      list = '{test_name};
    end
    foreach (list[index]) begin
      case (list[index])
        "crc": test_crc();
        "link_random": test_random();
        "link_dup_ack": test_dup_ack();
        "link_first_flit_corrupt": test_first_flit_corrupt();
        "bringup_corrupt_train": test_bringup_corrupt_train();
        "link_both_saturated": test_both_saturated(1'b0);
        "link_both_saturated_hold": test_both_saturated(1'b1);
        "link_hold_credit_blocked": test_hold_credit_blocked();
        "link_hold_overdue": test_hold_overdue();
        "link_hold_lead": test_hold_lead();
        "link_hold_bringup": test_hold_bringup();
        "link_hold_keepalive": test_hold_keepalive();
        "link_hold_keepalive_blocked": test_hold_keepalive_blocked();
        "link_streaming": test_streaming();
        "link_one_way_down": test_one_way_down();
        "link_idle_down_longest": test_idle_down_longest();
        "link_keepalive_after_silence": test_keepalive_after_silence();
        "link_replay_timer_longest": test_replay_timer_longest();
        "link_retry_limit": test_retry_limit();
        "link_credit_kept": test_credit_kept();
        "link_retrain": test_retrain();
        "link_latency": test_latency();
        "link_pair_failover": test_pair_failover();
        "link_pair_route_failover": test_pair_route_failover();
        "link_pair_route_software": test_pair_route_software();
        "link_stale_session": test_stale_session();
        "link_early_commit": test_early_commit();
        "link_early_bad_crc": test_early_bad_crc();
        "link_early_bad_header": test_early_bad_header();
        "link_early_stall": test_early_stall();
        "link_early_down": test_early_down();
        "link_early_random": test_early_random();
        "link_pair_early": test_pair_early();
        default: $fatal(1, "unknown test %s", list[index]);
      endcase
      $display("PASS %s", list[index]);
    end
    if (list.size() > 1) begin
      $display("PASS all");
    end
    $finish;
  end

endmodule
