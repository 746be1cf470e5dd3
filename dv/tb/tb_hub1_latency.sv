// hub 0 with a far-end link on child ports 0 to 3 and on the parent port, each through a PHY model
module tb_hub1_latency;
  import ddb_pkg::*;
  import ddb_tb_pkg::*;

  localparam int unsigned PHY_DELAY_SHORT = 1;
  localparam int unsigned PHY_DELAY_LONG = 8;
  localparam int unsigned FAR_PORTS = PORT_PARENT + 1;
  localparam link_cfg_t FAR_CFG = '{enable: 1'b1, hold_down: 1'b0};
  localparam link_timing_t FAR_TIMING = '{
      replay_timer: REPLAY_TIMER_RESET,
      retry_limit: RETRY_LIMIT_RESET,
      keepalive: KEEPALIVE_RESET,
      idle_down: IDLE_DOWN_RESET
  };
  localparam link_timing_t FAR_TIMING_FAULTS = '{
      replay_timer: REPLAY_TIMER_RESET,
      retry_limit: 8'd255,
      keepalive: KEEPALIVE_RESET,
      idle_down: 16'hffff
  };

  localparam int unsigned HEADER_BEAT = FLIT_HEADER_BEAT;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // hub pins
  logic [NUM_PORTS-1:0][31:0] tx_data;
  logic [NUM_PORTS-1:0]       tx_valid;
  logic [NUM_PORTS-1:0]       tx_ready;
  logic [NUM_PORTS-1:0][31:0] rx_data;
  logic [NUM_PORTS-1:0]       rx_valid;
  logic [NUM_PORTS-1:0]       link_up;

  // far-end pins
  logic [31:0] far_tx_data [FAR_PORTS];
  logic        far_tx_valid[FAR_PORTS];
  logic        far_tx_ready[FAR_PORTS];
  logic [31:0] far_rx_data [FAR_PORTS];
  logic        far_rx_valid[FAR_PORTS];
  logic        far_link_up [FAR_PORTS];

  // far-end messages, driven by the tests
  logic         far_send_valid[FAR_PORTS];
  msg_t         far_send_msg  [FAR_PORTS];
  logic         far_send_ready[FAR_PORTS];
  logic         far_recv_valid[FAR_PORTS];
  msg_t         far_recv_msg  [FAR_PORTS];
  logic         far_recv_pop  [FAR_PORTS];
  link_status_t far_status    [FAR_PORTS];

  // A test chooses its far ends in boot, while reset is asserted. The fault tests take the 8-cycle PHY
  // models, whose corruption they drive, and far ends that never give up their link. The allowance tests
  // take the 1-cycle PHY models.
  bit faults;

  // PHY faults, hub to far end (ab) and back (ba)
  int unsigned corrupt_ab[FAR_PORTS];
  int unsigned corrupt_ba[FAR_PORTS];

  // A stopped port's PHY takes no beat from the hub while link-up stays high. The hub's valid is kept from
  // the PHY model as well, so that the model carries no beat that the hub still holds.
  bit hub_tx_stop[FAR_PORTS];

  ddb_tb_hub u_hub0 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .phy_tx_data_o (tx_data),
    .phy_tx_valid_o(tx_valid),
    .phy_tx_ready_i(tx_ready),
    .phy_rx_data_i (rx_data),
    .phy_rx_valid_i(rx_valid),
    .phy_link_up_i (link_up)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    if (p < FAR_PORTS) begin : g_far
      logic        a_tx_ready[2];
      logic [31:0] a_rx_data [2];
      logic        a_rx_valid[2];
      logic        a_link_up [2];
      logic        b_tx_ready[2];
      logic [31:0] b_rx_data [2];
      logic        b_rx_valid[2];
      logic        b_link_up [2];

      // The PHY model that the test did not choose has its link disabled and no corruption, so that it
      // carries nothing and draws no random numbers.
      for (genvar k = 0; k < 2; k++) begin : g_phy
        localparam bit LONG = (k == 1);

        ddb_phy_model #(
          .DELAY(LONG ? PHY_DELAY_LONG : PHY_DELAY_SHORT)
        ) u_phy (
          .clk_i             (clk),
          .rst_ni            (rst_n),
          .a_tx_data_i       (tx_data[p]),
          .a_tx_valid_i      (tx_valid[p] && !hub_tx_stop[p]),
          .a_tx_ready_o      (a_tx_ready[k]),
          .a_rx_data_o       (a_rx_data[k]),
          .a_rx_valid_o      (a_rx_valid[k]),
          .a_link_up_o       (a_link_up[k]),
          .b_tx_data_i       (far_tx_data[p]),
          .b_tx_valid_i      (far_tx_valid[p]),
          .b_tx_ready_o      (b_tx_ready[k]),
          .b_rx_data_o       (b_rx_data[k]),
          .b_rx_valid_o      (b_rx_valid[k]),
          .b_link_up_o       (b_link_up[k]),
          .link_en_i         (faults == LONG),
          .skew_a_i          (0),
          .skew_b_i          (0),
          .corrupt_ab_i      ((faults == LONG) ? corrupt_ab[p] : 0),
          .corrupt_ba_i      ((faults == LONG) ? corrupt_ba[p] : 0),
          .toggle_ready_i    (1'b0),
          .stall_a_i         (1'b0),
          .stall_b_i         (1'b0),
          .drop_ack_ab_i     (-1),
          .drop_ack_ba_i     (-1),
          .beats_ab_o        (),
          .beats_ba_o        (),
          .corrupted_ab_o    (),
          .corrupted_ba_o    (),
          .flits_ab_o        (),
          .flits_ba_o        (),
          .dropped_ab_o      (),
          .dropped_ba_o      (),
          .drop_missed_o     (),
          .last_seq_ab_o     (),
          .last_seq_ba_o     (),
          .copies_ab_o       (),
          .copies_ba_o       (),
          .nulls_ab_o        (),
          .nulls_ba_o        (),
          .strike_ab_i       (1'b0),
          .strike_ba_i       (1'b0),
          .strike_beat_ab_i  (0),
          .strike_beat_ba_i  (0),
          .strike_mask_ab_i  ('0),
          .strike_mask_ba_i  ('0),
          .struck_ab_o       (),
          .struck_ba_o       (),
          .struck_header_ab_o(),
          .struck_header_ba_o(),
          .strike_missed_ab_o(),
          .strike_missed_ba_o()
        );
      end

      assign tx_ready[p] = a_tx_ready[faults] && !hub_tx_stop[p];
      assign rx_data[p] = a_rx_data[faults];
      assign rx_valid[p] = a_rx_valid[faults];
      assign link_up[p] = a_link_up[faults];
      assign far_tx_ready[p] = b_tx_ready[faults];
      assign far_rx_data[p] = b_rx_data[faults];
      assign far_rx_valid[p] = b_rx_valid[faults];
      assign far_link_up[p] = b_link_up[faults];

      ddb_link u_far (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .cfg_i         (FAR_CFG),
        .timing_i      (faults ? FAR_TIMING_FAULTS : FAR_TIMING),
        .retrain_i     (1'b0),
        .tx_valid_i    (far_send_valid[p]),
        .tx_msg_i      (far_send_msg[p]),
        .tx_ready_o    (far_send_ready[p]),
        .tx_free_o     (),
        .null_hold_i   (1'b0),
        .rx_valid_o    (far_recv_valid[p]),
        .rx_early_o    (),
        .rx_msg_o      (far_recv_msg[p]),
        .rx_pop_i      (far_recv_pop[p]),
        .rx_commit_o   (),
        .status_o      (far_status[p]),
        .down_o        (),
        .phy_tx_data_o (far_tx_data[p]),
        .phy_tx_valid_o(far_tx_valid[p]),
        .phy_tx_ready_i(far_tx_ready[p]),
        .phy_rx_data_i (far_rx_data[p]),
        .phy_rx_valid_i(far_rx_valid[p]),
        .phy_link_up_i (far_link_up[p])
      );
    end else begin : g_open
      assign tx_ready[p] = 1'b1;
      assign rx_data[p] = '0;
      assign rx_valid[p] = 1'b0;
      assign link_up[p] = 1'b0;
    end
  end

  function automatic int unsigned phy_delay();
    return faults ? PHY_DELAY_LONG : PHY_DELAY_SHORT;
  endfunction

  // flits on the hub's pins

  typedef struct {
    logic [31:0] beat[FLIT_BEATS];
    longint      cycle[FLIT_BEATS];
  } window_t;

  function automatic logic [31:0] crc32(logic [31:0] beat0, logic [31:0] beat1, logic [31:0] beat2);
    logic [95:0] body = {beat2, beat1, beat0};
    logic [31:0] crc = '1;
    for (int i = 0; i < 96; i++) crc = (crc >> 1) ^ ((body[i] ^ crc[0]) ? 32'hEDB8_8320 : 32'h0);
    return ~crc;
  endfunction

  // shift one beat in; 1 when the last four beats form a flit
  function automatic bit take_beat(ref window_t window, input logic [31:0] data, input longint cycle);
    for (int b = 0; b < FLIT_BEATS - 1; b++) begin
      window.beat[b] = window.beat[b+1];
      window.cycle[b] = window.cycle[b+1];
    end
    window.beat[FLIT_BEATS-1] = data;
    window.cycle[FLIT_BEATS-1] = cycle;
    return window.beat[FLIT_CRC_BEAT] == crc32(window.beat[0], window.beat[1], window.beat[2]);
  endfunction

  function automatic flit_type_e flit_type(window_t window);
    flit_beat0_t header = window.beat[HEADER_BEAT];
    return header.ftype;
  endfunction

  function automatic int flit_group(window_t window);
    flit_beat0_t header = window.beat[HEADER_BEAT];
    return int'(header.group);
  endfunction

  function automatic int flit_seq(window_t window);
    flit_beat0_t header = window.beat[HEADER_BEAT];
    return int'(header.seq);
  endfunction

  // event log, each event at the clock edge that samples it
  longint now;
  longint last_w_accept;
  longint previous_w_accept;
  longint null_end     [FAR_PORTS];
  int     fold_refused;
  longint forced_check;
  int     release_held;
  longint child_rx_end [NUM_CHILDREN][NUM_GROUPS];
  longint down_rx_end  [NUM_GROUPS];
  longint up_tx_start  [NUM_GROUPS];
  longint down_tx_start[NUM_CHILDREN][NUM_GROUPS];
  longint abort_tx_start[NUM_CHILDREN][NUM_GROUPS];
  longint wake_rise    [NUM_MEMBERS];
  longint abort_rx_end [NUM_GROUPS];
  longint child_abort_rx_end[NUM_GROUPS];
  longint last_fold_access;

  // acknowledgments that the hub receives, counted each time the ack field moves on
  logic [SEQ_W-1:0] rx_ack   [FAR_PORTS];
  int unsigned      ack_moves[FAR_PORTS];

  logic [NUM_MEMBERS-1:0] wake_q;
  window_t hub_tx_window[FAR_PORTS];
  // beats of the flit in progress that the hub's PHY has taken
  int      hub_tx_beats[FAR_PORTS];
  window_t hub_rx_window[FAR_PORTS];
  window_t far_rx_window[FAR_PORTS];

  // a far end pops only flits it has received whole, so that it never claims one on its header
  int     far_next_seq[FAR_PORTS];
  // a far end frees no entry while it keeps its flits, so it acknowledges them but returns no credit
  bit     far_keep[FAR_PORTS];
  longint far_pop_from[FAR_PORTS][$];

  always @(posedge clk) begin
    int g;
    flit_beat2_t tail;
    now++;
    if (u_hub0.axi.wvalid && u_hub0.axi.wready && u_hub0.axi.wlast) begin
      previous_w_accept = last_w_accept;
      last_w_accept = now;
    end

    for (int p = 0; p < FAR_PORTS; p++) begin
      if (tx_valid[p] && tx_ready[p]) hub_tx_beats[p]++;
      if (tx_valid[p] && tx_ready[p] && take_beat(hub_tx_window[p], tx_data[p], now)) begin
        hub_tx_beats[p] = 0;
        g = flit_group(hub_tx_window[p]);
        if (flit_type(hub_tx_window[p]) == FLIT_NULL) null_end[p] = now;
        if (g < NUM_GROUPS) begin
          if (p == PORT_PARENT && flit_type(hub_tx_window[p]) == FLIT_ARRIVE && up_tx_start[g] < 0)
            up_tx_start[g] = hub_tx_window[p].cycle[0];
          if (p < NUM_CHILDREN && flit_type(hub_tx_window[p]) == FLIT_RELEASE && down_tx_start[p][g] < 0)
            down_tx_start[p][g] = hub_tx_window[p].cycle[0];
          if (p < NUM_CHILDREN && flit_type(hub_tx_window[p]) == FLIT_ABORT && abort_tx_start[p][g] < 0)
            abort_tx_start[p][g] = hub_tx_window[p].cycle[0];
        end
      end

      if (rx_valid[p] && take_beat(hub_rx_window[p], rx_data[p], now)) begin
        tail = hub_rx_window[p].beat[FLIT_TAIL_BEAT];
        if (flit_type(hub_rx_window[p]) != FLIT_TRAIN && tail.ack != rx_ack[p]) begin
          rx_ack[p] = tail.ack;
          ack_moves[p]++;
        end
        g = flit_group(hub_rx_window[p]);
        if (g < NUM_GROUPS) begin
          if (p < NUM_CHILDREN && flit_type(hub_rx_window[p]) == FLIT_ARRIVE) child_rx_end[p][g] = now;
          if (p == PORT_PARENT && flit_type(hub_rx_window[p]) == FLIT_RELEASE) down_rx_end[g] = now;
          if (p == PORT_PARENT && flit_type(hub_rx_window[p]) == FLIT_ABORT) abort_rx_end[g] = now;
          if (p < NUM_CHILDREN && flit_type(hub_rx_window[p]) == FLIT_ABORT && child_abort_rx_end[g] < 0)
            child_abort_rx_end[g] = now;
        end
      end

      if (far_rx_valid[p] && take_beat(far_rx_window[p], far_rx_data[p], now)) begin
        if (flit_type(far_rx_window[p]) inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT} &&
            flit_seq(far_rx_window[p]) == far_next_seq[p]) begin
          far_next_seq[p] = (far_next_seq[p] + 1) % (1 << SEQ_W);
          far_pop_from[p].push_back(now + 2);
        end
      end
    end

    // table refusals of the fold and waits of the member release, seen inside the hub
    if (u_hub0.u_hub.fold_rd_valid && !u_hub0.u_hub.fold_rd_ready) fold_refused++;
    if (u_hub0.u_hub.fold_wr_valid && !u_hub0.u_hub.fold_wr_ready) fold_refused++;
    if (u_hub0.u_hub.fold_rd_valid || u_hub0.u_hub.fold_wr_valid) last_fold_access = now;
    if (u_hub0.u_hub.rel_valid && !u_hub0.u_hub.rel_ready) release_held++;
    if (u_hub0.u_hub.u_sched.grant_check && u_hub0.u_hub.u_sched.force_check) forced_check = now;

    for (int m = 0; m < NUM_MEMBERS; m++) if (u_hub0.axi.wake[m] && !wake_q[m]) wake_rise[m] = now - 1;
    wake_q = u_hub0.axi.wake;
  end

  // last received beat of the latest child ARRIVE of group g, or -1
  function automatic longint last_child_rx(int g);
    longint last = -1;
    for (int p = 0; p < NUM_CHILDREN; p++) if (child_rx_end[p][g] > last) last = child_rx_end[p][g];
    return last;
  endfunction

  function automatic void clear_child_rx(int g);
    for (int p = 0; p < NUM_CHILDREN; p++) child_rx_end[p][g] = -1;
  endfunction

  // far-end message queues

  msg_t far_outbox[FAR_PORTS][$];
  msg_t far_inbox [FAR_PORTS][$];

  task automatic far_sender(int p);
    forever begin
      @(negedge clk);
      far_send_valid[p] = 1'b0;
      if (far_outbox[p].size() == 0) continue;
      far_send_valid[p] = 1'b1;
      far_send_msg[p] = far_outbox[p][0];
      forever begin
        #1;
        if (far_send_ready[p]) break;
        @(negedge clk);
      end
      void'(far_outbox[p].pop_front());
    end
  endtask

  task automatic far_receiver(int p);
    forever begin
      @(negedge clk);
      #1;
      far_recv_pop[p] = !far_keep[p] && far_recv_valid[p] && far_pop_from[p].size() > 0 &&
          far_pop_from[p][0] <= now;
      if (!far_recv_pop[p]) continue;
      void'(far_pop_from[p].pop_front());
      far_inbox[p].push_back(far_recv_msg[p]);
    end
  endtask

  ddb_env env;
  string  test_name;
  int     seed;

  `include "tb_hub1_latency_steps.svh"
  `include "tb_hub1_latency_tests.svh"
  `include "tb_hub1_far_tests.svh"
  `include "tb_hub1_epoch_wait_tests.svh"
  `include "tb_hub1_start_wait_tests.svh"
  `include "ddb_half_steps.svh"
  `include "tb_hub1_half_far_tests.svh"
  `include "tb_hub1_credit_tests.svh"

  task automatic run_test(string name);
    case (name)
      "allowance_a": run_allowances(1'b1, 1'b0, 1'b0);
      "allowance_b": run_allowances(1'b0, 1'b1, 1'b0);
      "allowance_c": run_allowances(1'b0, 1'b0, 1'b1);
      "abort_fanout_rearm": test_abort_fanout_rearm(OP_ADD);
      "abort_fanout_rearm_fadd": test_abort_fanout_rearm(OP_FADD);
      "four_children_together": test_four_children_together();
      "abort_fanout_set_epoch": test_abort_fanout_set_epoch(OP_ADD);
      "abort_fanout_set_epoch_fadd": test_abort_fanout_set_epoch(OP_FADD);
      "abort_fanout_enable": test_abort_fanout_enable();
      "start_wait_fold": test_start_wait_fold();
      "start_wait_drain": test_start_wait_drain();
      "start_wait_abort": test_start_wait_abort();
      "abort_fanout_reenable": test_abort_fanout_reenable();
      "abort_fanout_child_set_epoch": test_abort_fanout_child_set_epoch();
      "abort_fanout_other_group": test_abort_fanout_other_group();
      "quiesce_fifth_refused": test_quiesce_fifth_refused();
      "half_far": test_half_far();
      "half_abort_rearm": test_half_abort_rearm(8);
      "half_abort_rearm_long": test_half_abort_rearm(32);
      "credit_kept_start_wait": test_credit_kept_start_wait();
      "credit_kept_cmd_read": test_credit_kept_cmd_read();
      "phy_stuck_cmd_read": test_phy_stuck_cmd_read();
      "credit_kept_releases": test_credit_kept_releases();
      default: $fatal(1, "FAIL %s: no such test in tb_hub1_latency", name);
    endcase
  endtask

  initial begin
    faults = 1'b0;
    for (int p = 0; p < FAR_PORTS; p++) begin
      far_send_valid[p] = 1'b0;
      far_send_msg[p] = '0;
      far_recv_pop[p] = 1'b0;
      far_next_seq[p] = 0;
      far_keep[p] = 0;
      hub_tx_stop[p] = 0;
      hub_tx_beats[p] = 0;
      null_end[p] = -1;
      rx_ack[p] = '0;
      ack_moves[p] = 0;
      corrupt_ab[p] = 0;
      corrupt_ba[p] = 0;
    end
    wake_q = '0;
    now = 0;
    last_w_accept = -1;
    previous_w_accept = -1;
    fold_refused = 0;
    release_held = 0;
    forced_check = -1;
    last_fold_access = -1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "allowance_a";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    #1 rst_n = 1'b0;
    env = new(1, test_name);
    env.attach(0, u_hub0.axi, u_hub0.lite);
    env.start();
    for (int p = 0; p < FAR_PORTS; p++)
      fork
        automatic int port = p;
        far_sender(port);
        far_receiver(port);
      join_none
    run_test(test_name);
    env.finish();
  end

  final if (env != null && env.passed) $display("PASS %s", test_name);

endmodule
