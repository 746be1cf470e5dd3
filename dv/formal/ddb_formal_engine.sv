module ddb_formal_engine
  import ddb_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  arr_valid_i,
    input event_t                                arr_event_i,
    input logic   [   NUM_PORTS-1:0]             rx_valid_i,
    input logic   [   NUM_PORTS-1:0]             rx_early_i,
    input msg_t   [   NUM_PORTS-1:0]             rx_msg_i,
    input logic   [   NUM_PORTS-1:0]             rx_commit_i,
    input logic                                  check_valid_i,
    input logic   [     GROUP_W-1:0]             check_group_i,
    input logic                                  sweep_valid_i,
    input logic   [     GROUP_W-1:0]             sweep_group_i,
    input logic                                  cmd_valid_i,
    input event_t                                cmd_event_i,
    input logic   [      SLOT_W-1:0]             up_free_i,
    input logic   [   DJ_FREE_W-1:0]             dj_free_i,
    input logic   [   NUM_PORTS-1:0]             link_active_i,
    input logic   [   NUM_PORTS-1:0]             port_fault_i,
    input logic   [      TICK_W-1:0]             tick_start_i,
    input logic                                  tick_advance_i,
    input logic   [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout_i
);

  localparam int unsigned CHILD_USED = 0;
  localparam logic [NUM_PORTS-1:0] PORTS_USED = (NUM_PORTS'(1) << CHILD_USED) |
      (NUM_PORTS'(1) << PORT_PARENT);

  // reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // the tick starts anywhere and only moves forward, and the timeout registers hold still
  logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout_q;
  logic [      TICK_W-1:0]             tick_q;

  always_ff @(posedge clk_i) begin
    timeout_q <= timeout_i;
    if (!rst_n) begin
      tick_q <= tick_start_i;
    end else if (tick_advance_i) begin
      tick_q <= tick_q + TICK_W'(1);
    end
  end

  // scheduler and engine
  logic                             route;
  logic                             init_done;
  logic                             arr_pop;
  logic          [   NUM_PORTS-1:0] rx_pop;
  logic                             check_pop;
  logic                             sweep_pop;
  logic                             cmd_pop;
  logic                             retire_up;
  logic                             retire_dj;
  logic                             ev_valid;
  event_t                           ev;
  logic                             ev_up;
  logic                             ev_dj;
  logic                             arr_dec_valid;
  arr_decision_t                    arr_dec;
  logic                             mark_valid;
  logic          [     GROUP_W-1:0] mark_group;
  logic                             up_valid;
  msg_t                             up_msg;
  logic                             dj_valid;
  down_job_t                        dj;
  logic                             cmd_resp_valid;
  cmd_resp_t                        cmd_resp;
  logic                             stale;
  logic                             proto_err;
  logic                             timeout_abort;
  logic          [     GROUP_W-1:0] report_group;
  logic          [   MISSING_W-1:0] report_missing;
  logic          [   MISSING_W-1:0] read_missing;
  logic                             ev_open;
  logic                             parent_hold;
  logic          [NUM_CHILDREN-1:0] child_hold;
  logic                             fold_valid;
  fold_job_t                        fold;

  assign route = 1'b0;

  // Reset, the table sweep and the configuration of every group take about thirty cycles that the
  // search would spend on set-up alone. The proof script simulates this boot and starts the search
  // from its end, with every group ACTIVE in the configuration below and every input free.
  localparam int unsigned BOOT_COMMANDS = 2 * NUM_GROUPS;
  localparam int unsigned BOOT_CYCLES = 32;
  localparam int unsigned BOOT_W = $clog2(BOOT_CYCLES + 1);

  function automatic gcfg_t boot_cfg(int unsigned group);
    gcfg_t cfg;
    cfg = '0;
    cfg.op = OP_ADD;
    unique case (group)
      0: begin
        cfg.root = 1'b1;
        cfg.member_mask = NUM_MEMBERS'(4'b0011);
        cfg.child_mask = NUM_CHILDREN'(1);
        cfg.timeout_sel = TIMEOUT_SEL_W'(1);
      end
      1: begin
        cfg.member_mask = NUM_MEMBERS'(4'b1100);
        cfg.child_mask  = NUM_CHILDREN'(1);
      end
      2: begin
        cfg.root = 1'b1;
        cfg.member_mask = NUM_MEMBERS'(4'b0001);
      end
      default: begin
        cfg.member_mask = NUM_MEMBERS'(4'b1110);
        cfg.timeout_sel = TIMEOUT_SEL_W'(2);
      end
    endcase
    return cfg;
  endfunction

  logic   [                 BOOT_W-1:0] boot_cycle_q;
  logic   [$clog2(BOOT_COMMANDS+1)-1:0] boot_command_q;
  logic                                 booting;
  event_t                               boot_event;

  assign booting = boot_cycle_q != BOOT_W'(BOOT_CYCLES);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      boot_cycle_q   <= '0;
      boot_command_q <= '0;
    end else if (booting) begin
      boot_cycle_q <= boot_cycle_q + BOOT_W'(1);
      if (cmd_pop) begin
        boot_command_q <= boot_command_q + 1'b1;
      end
    end
  end

  assign boot_event = ddb_pkg::cmd_event(
      GROUP_W'(boot_command_q >> 1),
      boot_command_q[0] ? CMD_ENABLE : CMD_WRITE,
      boot_cfg(
          32'(boot_command_q >> 1))
  );

  // sources as the scheduler sees them
  logic                               arr_valid;
  logic   [NUM_PORTS-1:0]             rx_valid;
  logic   [NUM_PORTS-1:0]             rx_early;
  logic   [NUM_PORTS-1:0][DATA_W-1:0] rx_operand;
  logic                               check_valid;
  logic                               sweep_valid;
  logic                               cmd_valid;
  event_t                             cmd_event;
  logic   [   SLOT_W-1:0]             up_free;
  logic   [DJ_FREE_W-1:0]             dj_free;
  logic   [NUM_PORTS-1:0]             link_active;
  logic   [NUM_PORTS-1:0]             port_fault;

  assign arr_valid = !booting && arr_valid_i;
  assign rx_valid  = booting ? '0 : rx_valid_i;
  assign rx_early  = booting ? '0 : rx_early_i;

  // an early head is an ARRIVE, RELEASE or ABORT whose operand is still on its way
  logic [NUM_PORTS-1:0] early_sequenced;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign rx_operand[port] = rx_msg_i[port].operand;
    assign early_sequenced[port] = !rx_early_i[port] ||
        (rx_msg_i[port].ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT});
  end
  assign check_valid = !booting && check_valid_i;
  assign sweep_valid = !booting && sweep_valid_i;
  assign cmd_valid = booting ? (32'(boot_command_q) < BOOT_COMMANDS) : cmd_valid_i;
  assign cmd_event = booting ? boot_event : cmd_event_i;
  assign up_free = booting ? SLOT_W'(REPLAY_DEPTH) : up_free_i;
  assign dj_free = booting ? DJ_FREE_W'(DJ_DEPTH) : dj_free_i;
  assign link_active = booting ? '0 : link_active_i;
  assign port_fault = booting ? '0 : port_fault_i;

  ddb_event_sched u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .init_done_i        (init_done),
      .arr_valid_i        (arr_valid),
      .arr_event_i        (arr_event_i),
      .arr_pop_o          (arr_pop),
      .rx_valid_i         (rx_valid),
      .rx_early_i         (rx_early),
      .rx_msg_i           (rx_msg_i),
      .rx_pop_o           (rx_pop),
      .check_valid_i      (check_valid),
      .check_group_i      (check_group_i),
      .check_pop_o        (check_pop),
      .sweep_valid_i      (sweep_valid),
      .sweep_group_i      (sweep_group_i),
      .sweep_pop_o        (sweep_pop),
      .cmd_valid_i        (cmd_valid),
      .cmd_event_i        (cmd_event),
      .cmd_pop_o          (cmd_pop),
      .cmd_resp_valid_i   (cmd_resp_valid),
      .cmd_resp_i         (cmd_resp),
      .up_free_i          (up_free),
      .dj_free_i          (dj_free),
      .route_i            (route),
      .link_active_i      (link_active),
      .retire_up_i        (retire_up),
      .retire_dj_i        (retire_dj),
      .fold_item_free_i   (FOLD_ITEM_FREE_W'(FOLD_ITEMS)),
      .fold_done_free_i   (FOLD_DONE_FREE_W'(FOLD_DONE)),
      .fold_done_busy_i   ('0),
      .fold_done_group_i  ('0),
      .fold_job_valid_i   (1'b0),
      .fold_job_complete_i(1'b0),
      .fold_job_group_i   ('0),
      .fold_retire_up_i   (1'b0),
      .fold_retire_dj_i   (1'b0),
      .report_group_i     (report_group),
      .report_missing_i   (report_missing),
      .read_missing_i     (read_missing),
      .ev_valid_o         (ev_valid),
      .ev_o               (ev),
      .ev_up_o            (ev_up),
      .ev_dj_o            (ev_dj),
      .ev_open_o          (ev_open)
  );

  ddb_group_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .ev_valid_i      (ev_valid),
      .ev_i            (ev),
      .ev_up_i         (ev_up),
      .ev_dj_i         (ev_dj),
      .ev_open_i       (ev_open),
      .retire_up_o     (retire_up),
      .retire_dj_o     (retire_dj),
      .report_group_o  (report_group),
      .report_missing_o(report_missing),
      .read_missing_o  (read_missing),
      .rx_operand_i    (rx_operand),
      .rx_commit_i     (rx_commit_i),
      .tick_i          (tick_q),
      .timeout_i       (timeout_i),
      .route_i         (route),
      .link_active_i   (link_active),
      .port_fault_i    (port_fault),
      .init_done_o     (init_done),
      .arr_dec_valid_o (arr_dec_valid),
      .arr_dec_o       (arr_dec),
      .mark_valid_o    (mark_valid),
      .mark_group_o    (mark_group),
      .up_valid_o      (up_valid),
      .up_msg_o        (up_msg),
      .dj_valid_o      (dj_valid),
      .dj_o            (dj),
      .fold_valid_o    (fold_valid),
      .fold_o          (fold),
      .cmd_resp_valid_o(cmd_resp_valid),
      .cmd_resp_o      (cmd_resp),
      .stale_o         (stale),
      .proto_err_o     (proto_err),
      .timeout_abort_o (timeout_abort),
      .parent_hold_o   (parent_hold),
      .child_hold_o    (child_hold)
  );

  // shadow state
  logic                      s3_valid;
  logic                      s3_killed;
  event_t                    s3_event;
  logic                      s3_up_live;
  logic   [ NUM_MEMBERS-1:0] member_mask;
  logic   [NUM_CHILDREN-1:0] child_mask;
  logic                      root;
  logic                      fadd;
  logic   [     EPOCH_W-1:0] epoch;
  logic                      sense;
  logic   [ NUM_MEMBERS-1:0] members_counted;
  logic   [NUM_CHILDREN-1:0] children_counted;
  logic                      count_member;
  logic                      count_child;
  logic   [ NUM_MEMBERS-1:0] member_bit;
  logic   [NUM_CHILDREN-1:0] child_bit;
  logic                      complete;
  logic                      stale_event;
  logic                      stale_class;

  ddb_formal_engine_shadow u_shadow (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ev_valid_i        (ev_valid),
      .ev_i              (ev),
      .ev_up_i           (ev_up),
      .route_i           (route),
      .link_active_i     (link_active),
      .arr_dec_valid_i   (arr_dec_valid),
      .arr_dec_i         (arr_dec),
      .mark_valid_i      (mark_valid),
      .dj_valid_i        (dj_valid),
      .dj_i              (dj),
      .cmd_resp_valid_i  (cmd_resp_valid),
      .cmd_resp_i        (cmd_resp),
      .stale_i           (stale),
      .proto_err_i       (proto_err),
      .rx_commit_i       (rx_commit_i),
      .s3_valid_o        (s3_valid),
      .s3_killed_o       (s3_killed),
      .s3_event_o        (s3_event),
      .s3_up_live_o      (s3_up_live),
      .member_mask_o     (member_mask),
      .child_mask_o      (child_mask),
      .root_o            (root),
      .fadd_o            (fadd),
      .epoch_o           (epoch),
      .sense_o           (sense),
      .members_counted_o (members_counted),
      .children_counted_o(children_counted),
      .count_member_o    (count_member),
      .count_child_o     (count_child),
      .member_bit_o      (member_bit),
      .child_bit_o       (child_bit),
      .complete_o        (complete),
      .stale_event_o     (stale_event),
      .stale_class_o     (stale_class)
  );

  // member registers of the arrival port: one arrival pending per member
  logic        [NUM_MEMBERS-1:0]              pending_q;
  logic        [NUM_MEMBERS-1:0]              counted_q;
  logic        [NUM_MEMBERS-1:0][GROUP_W-1:0] counted_group_q;
  logic        [NUM_MEMBERS-1:0][EPOCH_W-1:0] counted_epoch_q;
  logic        [NUM_MEMBERS-1:0]              counted_sense_q;
  logic        [   MEMBER_W-1:0]              arrival_member;
  logic        [   MEMBER_W-1:0]              decision_member;

  ev_arrival_t                                arrival_fields;
  ev_cmd_t                                    command_fields;
  ev_arrival_t                                s3_arrival;
  ev_msg_t                                    s3_msg;

  assign arrival_fields = ev_arrival_t'(arr_event_i.ctrl[EV_ARRIVAL_W-1:0]);
  assign command_fields = ev_cmd_t'(cmd_event_i.ctrl[EV_CMD_W-1:0]);
  assign s3_arrival = ev_arrival_t'(s3_event.ctrl[EV_ARRIVAL_W-1:0]);
  assign s3_msg = ev_msg_t'(s3_event.ctrl[EV_MSG_W-1:0]);
  assign arrival_member = arrival_fields.member[MEMBER_W-1:0];
  assign decision_member = arr_dec.member[MEMBER_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      pending_q <= '0;
      counted_q <= '0;
      counted_group_q <= '0;
      counted_epoch_q <= '0;
      counted_sense_q <= '0;
    end else begin
      for (int member = 0; member < NUM_MEMBERS; member++) begin
        logic pending;
        logic counted;
        pending = pending_q[member];
        counted = counted_q[member];
        if (arr_pop && (arrival_member == MEMBER_W'(member))) begin
          pending = 1'b1;
        end
        if (arr_dec_valid && (decision_member == MEMBER_W'(member))) begin
          if (arr_dec.counted) begin
            counted = 1'b1;
            counted_group_q[member] <= arr_dec.group;
            counted_epoch_q[member] <= arr_dec.epoch;
            counted_sense_q[member] <= arr_dec.sense;
          end else begin
            pending = 1'b0;
          end
        end
        // the fan-out is modelled as taking the job at once
        if (dj_valid && dj.local_members && counted_q[member] &&
            (counted_group_q[member] == dj.group) && (counted_epoch_q[member] == dj.epoch) &&
            ((dj.kind == DJ_ABORT) || (counted_sense_q[member] == dj.sense))) begin
          pending = 1'b0;
          counted = 1'b0;
        end
        pending_q[member] <= pending;
        counted_q[member] <= counted;
      end
    end
  end

  // sources and configuration
  always_comb begin
    if (started_q) begin
      a_arrival_kind : assume (!arr_valid_i || (arr_event_i.kind == EV_ARRIVE));
      a_arrival_member : assume (!arr_valid_i || (32'(arrival_fields.member) < NUM_MEMBERS));
      a_arrival_not_pending : assume (!arr_valid_i || !pending_q[arrival_member]);
      a_command_kind : assume (!cmd_valid_i || (cmd_event_i.kind == EV_CMD));
      a_one_child : assume (command_fields.child_mask[NUM_CHILDREN-1:1] == '0);
      a_no_fadd : assume (op_fold_fmt(command_fields.op) == FOLD_NONE);
      a_ports_used : assume ((rx_valid_i & ~PORTS_USED) == '0);
      a_early_valid : assume ((rx_early_i & ~rx_valid_i) == '0);
      a_early_sequenced : assume (&early_sequenced);
      a_other_ports_idle : assume (((link_active_i | port_fault_i) & ~PORTS_USED) == '0);
      a_timeouts_fixed : assume (timeout_i == timeout_q);
    end
  end

  // reach: every kind of episode end within the depth
  always_comb begin
    if (started_q) begin
      c_root_release : cover (dj_valid && (dj.kind == DJ_RELEASE) && (dj.group == GROUP_W'(0)));
      c_up_arrive :
      cover (up_valid && (up_msg.ftype == FLIT_ARRIVE) && (up_msg.group == FLIT_GROUP_W'(1)));
      c_second_episode : cover (count_member && (s3_event.group == GROUP_W'(2)) && sense);
      c_second_release :
      cover (dj_valid && (dj.kind == DJ_RELEASE) && (dj.group == GROUP_W'(0)) && sense);
      c_stale_flit : cover (stale_event);
      c_killed : cover (s3_killed);
      c_early_counted : cover (count_child && s3_event.early);
      c_blocked_abort : cover (count_member && complete && !root && !s3_up_live);
    end
  end

`ifdef DDB_FORMAL_ONCE
  always_comb begin
    if (started_q) begin
      if (count_member) begin
        p_member_once : assert ((members_counted & member_bit) == '0);
        p_member_in_mask : assert ((member_mask & member_bit) != '0);
        p_member_episode :
        assert ((arr_dec.group == s3_event.group) &&
                                   (arr_dec.member == s3_arrival.member) &&
                                   (arr_dec.epoch == epoch) && (arr_dec.sense == sense));
      end
      if (count_child) begin
        p_child_once : assert ((children_counted & child_bit) == '0);
        p_child_in_mask : assert ((child_mask & child_bit) != '0);
        p_child_episode : assert ((s3_msg.epoch == epoch) && (s3_msg.sense == sense));
      end
      if (dj_valid && dj.local_members) begin
        p_job_frees_episode :
        assert (s3_valid && (dj.group == s3_event.group) &&
                                      (dj.epoch == epoch) &&
                                      ((dj.kind == DJ_ABORT) || (dj.sense == sense)));
      end
    end
  end
`endif

`ifdef DDB_FORMAL_RELEASE
  always_comb begin
    if (started_q) begin
      p_decision_at_write : assert (arr_dec_valid == (s3_valid && (s3_event.kind == EV_ARRIVE)));
      if (dj_valid && (dj.kind == DJ_RELEASE)) begin
        p_release_complete : assert (s3_valid && (dj.group == s3_event.group) && complete);
      end
      if (up_valid && (up_msg.ftype == FLIT_ARRIVE)) begin
        p_up_complete :
        assert (s3_valid && (up_msg.group == FLIT_GROUP_W'(s3_event.group)) && complete);
      end
      if ((count_member || count_child) && complete && root && !fadd) begin
        p_root_release_bound :
        assert (dj_valid && (dj.kind == DJ_RELEASE) && (dj.group == s3_event.group));
      end
      if ((count_member || count_child) && complete && !root && !fadd && s3_up_live) begin
        p_up_bound :
        assert (up_valid && (up_msg.ftype == FLIT_ARRIVE) &&
                             (up_msg.group == FLIT_GROUP_W'(s3_event.group)));
      end
      if (count_member && complete && !root && !s3_up_live) begin
        p_blocked_aborts :
        assert (dj_valid && (dj.kind == DJ_ABORT) && (dj.outcome == OUT_ABORT_LINK) &&
                (dj.group == s3_event.group) && !up_valid);
      end
    end
  end
`endif

`ifdef DDB_FORMAL_KILL
  // reservations of each event, as held at its write stage
  logic [2:0] held_up_q;
  logic [2:0] held_dj_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      held_up_q <= '0;
      held_dj_q <= '0;
    end else begin
      held_up_q <= {held_up_q[1:0], ev_valid && ev_up};
      held_dj_q <= {held_dj_q[1:0], ev_valid && ev_dj};
    end
  end

  always_comb begin
    if (started_q && s3_killed) begin
      p_killed_no_write : assert (!u_engine.s3_write_q);
      p_killed_no_output :
      assert (!dj_valid && !up_valid && !mark_valid && !arr_dec_valid && !cmd_resp_valid &&
              !stale && !proto_err && !fold_valid && !timeout_abort);
      p_killed_returns_slots : assert ((retire_up == held_up_q[2]) && (retire_dj == held_dj_q[2]));
    end
  end
`endif

`ifdef DDB_FORMAL_STALE
  always_comb begin
    if (started_q && stale_event) begin
      p_stale_no_write : assert (!u_engine.s3_write_q);
      p_stale_no_output :
      assert (!dj_valid && !up_valid && !mark_valid && !arr_dec_valid && !cmd_resp_valid);
      p_stale_reported : assert ((stale == stale_class) && (proto_err == !stale_class));
    end
  end
`endif

  // The fold rows of the scheduler hold zero, so their clock gate can be left out (see
  // ddb_formal_engine_gate.sv). The formal size keeps every group in one row.
  always_comb begin
    if (started_q) begin
      p_fadd_rows_clear : assert (u_sched.g_fold.rows[0] == '0);
    end
  end

  logic unused_harness;
  assign unused_harness = ^{rx_pop, check_pop, sweep_pop, cmd_pop, mark_group, timeout_abort,
                            cmd_resp, ev_dj, fold_valid, fold};

endmodule
