`include "ddb_assert.svh"

module tb_engine;
  import ddb_pkg::*;
  import engine_tb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned TICK_DIV = 4;
  localparam int unsigned PARENT_BURST = 8;
  localparam int unsigned NUM_RR_SOURCES = NUM_CHILDREN + 3;

  // how the emulated link hands a message over: whole, or early on its header with a decision
  // to commit, or killed because the flit is late, fails its CRC or has a corrupt header
  typedef enum int {
    RX_WHOLE,
    RX_EARLY_COMMIT,
    RX_EARLY_LATE,
    RX_EARLY_CRC,
    RX_EARLY_HEADER
  } rx_plan_e;

  typedef struct {
    msg_t     msg;
    msg_t     header;
    rx_plan_e plan;
  } rx_item_t;

  typedef struct {
    tb_event_t ev;
    bit        fold;
    bit        up;
    longint    s0;
    bit        early;
    bit        kill;
    msg_t      msg;
  } pending_t;

  typedef struct {
    longint due;
    int     port;
    msg_t   msg;
  } delayed_msg_t;

  // clock and reset
  logic clk_i = 1'b0;
  logic rst_ni;
  logic rst_raw_n;

  always #2 clk_i = ~clk_i;

  ddb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_raw_n),
      .rst_no(rst_ni)
  );

  // sources
  logic                                              arr_valid;
  event_t                                            arr_event;
  logic                                              arr_pop;
  logic          [       NUM_PORTS-1:0]              rx_valid;
  logic          [       NUM_PORTS-1:0]              rx_early;
  msg_t          [       NUM_PORTS-1:0]              rx_msg;
  logic          [       NUM_PORTS-1:0]              rx_pop;
  logic          [       NUM_PORTS-1:0]              rx_commit;
  logic          [       NUM_PORTS-1:0][ DATA_W-1:0] rx_operand;
  logic                                              check_valid;
  logic          [         GROUP_W-1:0]              check_group;
  logic                                              check_pop;
  logic                                              sweep_valid;
  logic          [         GROUP_W-1:0]              sweep_group;
  logic                                              sweep_pop;
  logic                                              cmd_valid;
  event_t                                            cmd_event;
  logic                                              cmd_pop;
  logic          [          SLOT_W-1:0]              up_free;
  logic          [       DJ_FREE_W-1:0]              dj_free;
  logic                                              route;
  logic          [       NUM_PORTS-1:0]              link_active;
  logic          [       NUM_PORTS-1:0]              port_fault;
  logic          [          TICK_W-1:0]              tick;
  logic          [    NUM_TIMEOUTS-1:0][ TICK_W-1:0] timeouts;

  // scheduler to engine
  logic                                              ev_valid;
  event_t                                            ev;
  logic                                              ev_up;
  logic                                              ev_dj;
  logic                                              retire_up;
  logic                                              retire_dj;

  // fold sequencer, emulated by the bench
  logic                                              fold_job_valid;
  fold_job_t                                         fold_job;
  logic          [FOLD_ITEM_FREE_W-1:0]              fold_item_free;
  logic          [FOLD_DONE_FREE_W-1:0]              fold_done_free;
  logic          [       FOLD_DONE-1:0]              fold_done_busy;
  logic          [       FOLD_DONE-1:0][GROUP_W-1:0] fold_done_group;
  logic                                              fold_retire_up;
  logic                                              fold_retire_dj;

  // engine results
  logic                                              init_done;
  logic                                              arr_dec_valid;
  arr_decision_t                                     arr_dec;
  logic                                              mark_valid;
  logic          [         GROUP_W-1:0]              mark_group;
  logic                                              up_valid;
  msg_t                                              up_msg;
  logic                                              dj_valid;
  down_job_t                                         dj;
  logic                                              cmd_resp_valid;
  cmd_resp_t                                         cmd_resp;
  logic                                              stale;
  logic                                              proto_err;
  logic                                              timeout_abort;
  logic          [         GROUP_W-1:0]              report_group;
  logic          [       MISSING_W-1:0]              report_missing;
  logic          [       MISSING_W-1:0]              read_missing;
  logic                                              ev_open;
  logic                                              parent_hold;
  logic          [    NUM_CHILDREN-1:0]              child_hold;

  ddb_event_sched u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done),
      .arr_valid_i        (arr_valid),
      .arr_event_i        (arr_event),
      .arr_pop_o          (arr_pop),
      .rx_valid_i         (rx_valid),
      .rx_early_i         (rx_early),
      .rx_msg_i           (rx_msg),
      .rx_pop_o           (rx_pop),
      .check_valid_i      (check_valid),
      .check_group_i      (check_group),
      .check_pop_o        (check_pop),
      .sweep_valid_i      (sweep_valid),
      .sweep_group_i      (sweep_group),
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
      .fold_item_free_i   (fold_item_free),
      .fold_done_free_i   (fold_done_free),
      .fold_done_busy_i   (fold_done_busy),
      .fold_done_group_i  (fold_done_group),
      .fold_job_valid_i   (fold_job_valid),
      .fold_job_complete_i(fold_job.complete),
      .fold_job_group_i   (fold_job.group),
      .fold_retire_up_i   (fold_retire_up),
      .fold_retire_dj_i   (fold_retire_dj),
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
      .rst_ni          (rst_ni),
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
      .rx_commit_i     (rx_commit),
      .tick_i          (tick),
      .timeout_i       (timeouts),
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
      .fold_valid_o    (fold_job_valid),
      .fold_o          (fold_job),
      .cmd_resp_valid_o(cmd_resp_valid),
      .cmd_resp_o      (cmd_resp),
      .stale_o         (stale),
      .proto_err_o     (proto_err),
      .timeout_abort_o (timeout_abort),
      .parent_hold_o   (parent_hold),
      .child_hold_o    (child_hold)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rx_operand
    assign rx_operand[port] = rx_msg[port].operand;
  end

  // testbench state
  engine_model                 model;
  longint                      cycle;
  string                       test_name;

  tb_event_t                   arr_q            [        $];
  rx_item_t                    rx_q             [NUM_PORTS] [$];
  logic          [GROUP_W-1:0] sweep_q          [        $];
  tb_event_t                   cmd_q            [        $];
  int                          check_budget;
  longint                      last_check_cycle;
  longint                      max_check_gap;
  int                          check_next;
  tb_event_t                   grant_q          [        $];
  bit                          grant_parent_q   [        $];
  rx_item_t                    grant_item_q     [        $];

  // early messages: claim and decision per port, and what became of them
  longint                      claim_decision   [NUM_PORTS];
  longint                      rx_hold_until    [NUM_PORTS];
  int                          early_pct;
  int                          kill_pct;
  int                          early_commits;
  int                          early_kills;
  int                          replays;
  pending_t                    pend_q           [        $];
  delayed_msg_t                delayed_q        [        $];

  arr_decision_t               exp_dec          [        $];
  longint                      exp_dec_at       [        $];
  logic          [GROUP_W-1:0] exp_mark         [        $];
  longint                      exp_mark_at      [        $];
  msg_t                        exp_up           [        $];
  longint                      exp_up_at        [        $];
  down_job_t                   exp_dj           [        $];
  longint                      exp_dj_at        [        $];
  cmd_resp_t                   exp_cmd          [        $];
  longint                      exp_cmd_at       [        $];
  longint                      exp_stale_at     [        $];
  longint                      exp_proto_at     [        $];
  longint                      exp_timeout_at   [        $];
  fold_job_t                   exp_fold         [        $];
  longint                      exp_fold_at      [        $];
  fold_job_t                   seen_fold        [        $];

  // completions as the sequencer keeps them, each finishing a set time after it comes, and work
  // items, each living a few cycles
  typedef struct {
    bit                 valid;
    logic [GROUP_W-1:0] group;
    bit                 root;
    bit                 send;
    int                 left;
  } fold_ctx_t;

  typedef struct {
    logic [GROUP_W-1:0] group;
    int                 left;
  } fold_item_t;

  fold_ctx_t                   ctx              [     FOLD_DONE];
  fold_item_t                  items            [             $];
  int                          item_life = 5;
  int                          fold_delay = 6;
  int                          fold_outputs;
  int                          fold_cancels;
  longint                      fold_free_cycle  [    NUM_GROUPS];

  arr_decision_t               seen_dec         [             $];
  down_job_t                   seen_dj          [             $];
  msg_t                        seen_up          [             $];
  cmd_resp_t                   seen_cmd         [             $];
  int                          seen_stale;
  int                          seen_proto;
  int                          seen_timeout;
  int                          seen_mark;

  // output room models
  int                          up_count;
  down_job_t                   dj_queue         [             $];
  int                          up_drain_pct;
  int                          dj_drain_pct;

  // arrival port and neighbour emulation
  bit                          member_pending   [   NUM_MEMBERS];
  bit                          member_counted   [   NUM_MEMBERS];
  logic          [GROUP_W-1:0] member_group     [   NUM_MEMBERS];
  logic          [EPOCH_W-1:0] member_epoch     [   NUM_MEMBERS];
  bit                          member_sense     [   NUM_MEMBERS];
  bit                          auto_parent;
  int                          parent_abort_pct;
  bit                          child_busy       [int]            [NUM_CHILDREN];
  int                          tag_next;

  // grant statistics
  longint                      grants;
  longint                      arrival_grants;
  int                          parent_run;
  int                          max_parent_run;
  longint                      last_grant_slot  [NUM_RR_SOURCES];
  longint                      max_gap          [NUM_RR_SOURCES];
  bit                          track_gaps;
  bit                          flush_request;

  // operator each group was last written with, carried by the children's flits
  op_e                         group_op         [    NUM_GROUPS];

  function automatic int route_port();
    return (BACKUP_EN && route) ? PORT_BACKUP : PORT_PARENT;
  endfunction

  function automatic tb_event_t bench_msg_event(int port, msg_t msg, bit early);
    tb_event_t e = '0;
    e.kind  = EV_MSG;
    e.group = msg.group[GROUP_W-1:0];
    e.port  = PORT_W'(port);
    e.early = early;
    e.msg   = msg;
    return e;
  endfunction

  // what the link shows of a message on its header: the operand is not there yet, and a
  // corrupt first beat shows another group or type
  function automatic rx_item_t plan_item(msg_t msg, rx_plan_e plan);
    rx_item_t item;
    item.msg = msg;
    item.plan = plan;
    item.header = msg;
    if (plan != RX_WHOLE) item.header.operand = {$urandom, $urandom};
    if (plan == RX_EARLY_HEADER) begin
      if ($urandom_range(1)) item.header.group = msg.group ^ FLIT_GROUP_W'($urandom_range(1, 255));
      else item.header.ftype = flit_type_e'(msg.ftype ^ 4'($urandom_range(1, 15)));
    end
    return item;
  endfunction

  function automatic rx_plan_e random_plan();
    if ($urandom_range(99) >= early_pct) return RX_WHOLE;
    if ($urandom_range(99) >= kill_pct) return RX_EARLY_COMMIT;
    return rx_plan_e'($urandom_range(int'(RX_EARLY_LATE), int'(RX_EARLY_HEADER)));
  endfunction

  function automatic int source_index(tb_event_t e);
    case (e.kind)
      EV_ARRIVE: return 0;
      EV_MSG: return 1 + int'(e.port);
      EV_SWEEP: return NUM_CHILDREN + 1;
      EV_CMD: return NUM_CHILDREN + 2;
      default: return -1;
    endcase
  endfunction

  function automatic string entry_text(entry_t e);
    return $sformatf(
        {
          "state %0d cause %0d epoch %0d sense %0d counter %0d arrived %b armed %0d ",
          "deadline %0d acc %h members %h children %b root %0d op %0d tenant %0d sel %0d"
        },
        int'(e.state),
        int'(e.cause),
        e.epoch,
        e.sense,
        e.counter,
        e.child_arrived,
        e.armed,
        e.deadline,
        e.acc,
        e.member_mask,
        e.child_mask,
        e.root,
        int'(e.op),
        e.tenant,
        e.timeout_sel
    );
  endfunction

  // pulses that must come at a given cycle
  task automatic check_pulse(input string name, input logic seen, ref longint at[$],
                             inout int count);
    if (seen) begin
      if (at.size() == 0 || at[0] != cycle)
        $fatal(1, "%s: unexpected %s at cycle %0d", test_name, name, cycle);
      void'(at.pop_front());
      count++;
    end else if (at.size() != 0 && at[0] <= cycle) begin
      $fatal(1, "%s: missing %s due at cycle %0d", test_name, name, at[0]);
    end
  endtask

  // every output against the model, in order and at the expected cycle
  task automatic monitor();
    if (arr_dec_valid) begin
      if (exp_dec.size() == 0 || exp_dec_at[0] != cycle)
        $fatal(1, "%s: unexpected decision %p at cycle %0d", test_name, arr_dec, cycle);
      if (arr_dec !== exp_dec[0])
        $fatal(1, "%s: decision %p, expected %p", test_name, arr_dec, exp_dec[0]);
      void'(exp_dec.pop_front());
      void'(exp_dec_at.pop_front());
      seen_dec.push_back(arr_dec);
    end else if (exp_dec.size() != 0 && exp_dec_at[0] <= cycle) begin
      $fatal(1, "%s: missing decision %p", test_name, exp_dec[0]);
    end

    if (mark_valid) begin
      if (exp_mark.size() == 0 || exp_mark_at[0] != cycle || mark_group !== exp_mark[0])
        $fatal(1, "%s: unexpected mark of group %0d at cycle %0d", test_name, mark_group, cycle);
      void'(exp_mark.pop_front());
      void'(exp_mark_at.pop_front());
      seen_mark++;
    end else if (exp_mark.size() != 0 && exp_mark_at[0] <= cycle) begin
      $fatal(1, "%s: missing mark of group %0d", test_name, exp_mark[0]);
    end

    if (up_valid) begin
      if (exp_up.size() == 0 || exp_up_at[0] != cycle)
        $fatal(1, "%s: unexpected up message %p at cycle %0d", test_name, up_msg, cycle);
      if (up_msg !== exp_up[0])
        $fatal(1, "%s: up message %p, expected %p", test_name, up_msg, exp_up[0]);
      void'(exp_up.pop_front());
      void'(exp_up_at.pop_front());
      seen_up.push_back(up_msg);
    end else if (exp_up.size() != 0 && exp_up_at[0] <= cycle) begin
      $fatal(1, "%s: missing up message %p", test_name, exp_up[0]);
    end

    if (dj_valid) begin
      if (exp_dj.size() == 0 || exp_dj_at[0] != cycle)
        $fatal(1, "%s: unexpected down job %p at cycle %0d", test_name, dj, cycle);
      if (dj !== exp_dj[0]) $fatal(1, "%s: down job %p, expected %p", test_name, dj, exp_dj[0]);
      void'(exp_dj.pop_front());
      void'(exp_dj_at.pop_front());
      seen_dj.push_back(dj);
    end else if (exp_dj.size() != 0 && exp_dj_at[0] <= cycle) begin
      $fatal(1, "%s: missing down job %p", test_name, exp_dj[0]);
    end

    if (cmd_resp_valid) begin
      if (exp_cmd.size() == 0 || exp_cmd_at[0] != cycle)
        $fatal(1, "%s: unexpected command response at cycle %0d", test_name, cycle);
      if (cmd_resp !== exp_cmd[0])
        $fatal(
            1,
            "%s: command response at cycle %0d\n  got      %0d %s\n  expected %0d %s",
            test_name,
            cycle,
            cmd_resp.ok,
            entry_text(
                cmd_resp.entry
            ),
            exp_cmd[0].ok,
            entry_text(
                exp_cmd[0].entry
            )
        );
      void'(exp_cmd.pop_front());
      void'(exp_cmd_at.pop_front());
      seen_cmd.push_back(cmd_resp);
    end else if (exp_cmd.size() != 0 && exp_cmd_at[0] <= cycle) begin
      $fatal(1, "%s: missing command response", test_name);
    end

    if (fold_job_valid) begin
      if (exp_fold.size() == 0 || exp_fold_at[0] != cycle)
        $fatal(1, "%s: unexpected fold job %p at cycle %0d", test_name, fold_job, cycle);
      if (fold_job !== exp_fold[0])
        $fatal(1, "%s: fold job %p, expected %p", test_name, fold_job, exp_fold[0]);
      void'(exp_fold.pop_front());
      void'(exp_fold_at.pop_front());
      seen_fold.push_back(fold_job);
    end else if (exp_fold.size() != 0 && exp_fold_at[0] <= cycle) begin
      $fatal(1, "%s: missing fold job %p", test_name, exp_fold[0]);
    end

    check_pulse("stale drop", stale, exp_stale_at, seen_stale);
    check_pulse("protocol error", proto_err, exp_proto_at, seen_proto);
    check_pulse("timeout abort", timeout_abort, exp_timeout_at, seen_timeout);
  endtask

  // model step two cycles after the read, when the engine combines
  task automatic run_model();
    while (pend_q.size() != 0 && pend_q[0].s0 + 2 == cycle) begin
      pending_t p = pend_q.pop_front();
      expect_t  x;
      longint   at = cycle + 1;
      if (p.kill) begin
        early_kills++;
        continue;
      end
      // a committed early message is applied with the flit as it was received whole
      if (p.early) begin
        p.ev.msg = p.msg;
        early_commits++;
      end
      // the group's operator after every earlier event, against the bit that came with the arrival
      if (p.ev.kind == EV_ARRIVE && p.fold != (FP32_EN && is_fold(model.get(int'(p.ev.group)).op)))
        $fatal(
            1, "%s: arrival on group %0d granted with fold bit %0d", test_name, p.ev.group, p.fold
        );
      x = model.step(p.ev, tick, timeouts, route, port_fault, p.up && link_active[route_port()]);
      if (x.has_dec) begin
        exp_dec.push_back(x.dec);
        exp_dec_at.push_back(at);
      end
      if (x.has_mark) begin
        exp_mark.push_back(p.ev.group);
        exp_mark_at.push_back(at);
      end
      if (x.has_up) begin
        exp_up.push_back(x.up);
        exp_up_at.push_back(at);
      end
      if (x.has_dj) begin
        exp_dj.push_back(x.dj);
        exp_dj_at.push_back(at);
      end
      if (x.has_cmd) begin
        exp_cmd.push_back(x.cmd);
        exp_cmd_at.push_back(at);
      end
      if (x.has_fold) begin
        exp_fold.push_back(x.fold);
        exp_fold_at.push_back(at);
      end
      if (x.stale) exp_stale_at.push_back(at);
      if (x.proto) exp_proto_at.push_back(at);
      if (x.timeout) exp_timeout_at.push_back(at);
    end
    if (pend_q.size() != 0 && pend_q[0].s0 + 2 < cycle)
      $fatal(1, "%s: model fell behind", test_name);
  endtask

  // what the arrival port and the fan-out do with the engine results
  task automatic emulate();
    if (arr_dec_valid) begin
      int m = int'(arr_dec.member);
      if (m < NUM_MEMBERS) begin
        if (arr_dec.counted) begin
          member_counted[m] = 1;
          member_group[m]   = arr_dec.group;
          member_epoch[m]   = arr_dec.epoch;
          member_sense[m]   = arr_dec.sense;
        end else begin
          member_pending[m] = 0;
        end
      end
    end

    if (mark_valid) begin
      foreach (arr_q[i]) if (arr_q[i].group == mark_group) arr_q[i].arrival.marked = 1;
    end

    fold_emulate();

    if (up_valid) begin
      if (!link_active[route_port()] || up_count == 0)
        $fatal(1, "%s: up message without room in the link", test_name);
      up_count--;
      if (auto_parent && up_msg.ftype == FLIT_ARRIVE) begin
        delayed_msg_t d;
        d.due = cycle + 4 + longint'($urandom_range(40));
        d.port = route_port();
        d.msg = up_msg;
        d.msg.ftype = ($urandom_range(99) < parent_abort_pct) ? FLIT_ABORT : FLIT_RELEASE;
        d.msg.operand = {$urandom, $urandom};
        delayed_q.push_back(d);
      end
    end
    if (up_count < REPLAY_DEPTH && $urandom_range(99) < up_drain_pct) up_count++;

    if (dj_valid) begin
      if (dj_queue.size() >= DJ_DEPTH) $fatal(1, "%s: down job queue overflow", test_name);
      dj_queue.push_back(dj);
      if (child_busy.exists(int'(dj.group))) begin
        for (int c = 0; c < NUM_CHILDREN; c++) child_busy[int'(dj.group)][c] = 0;
      end
    end
    if (dj_queue.size() != 0 && $urandom_range(99) < dj_drain_pct) begin
      down_job_t job = dj_queue.pop_front();
      if (job.local_members) begin
        for (int m = 0; m < NUM_MEMBERS; m++) begin
          if (member_counted[m] && member_group[m] == job.group && member_epoch[m] == job.epoch &&
              (job.kind == DJ_ABORT || member_sense[m] == job.sense)) begin
            member_counted[m] = 0;
            member_pending[m] = 0;
          end
        end
      end
    end

    for (int i = 0; i < delayed_q.size(); i++) begin
      if (delayed_q[i].due <= cycle) begin
        rx_q[delayed_q[i].port].push_back(plan_item(delayed_q[i].msg, random_plan()));
        delayed_q.delete(i);
        i--;
      end
    end
  endtask

  // the fold sequencer: work items, completions, cancel, and the output with its retire
  task automatic fold_emulate();
    bit up_out;
    bit dj_out;
    int free;
    up_out = 0;
    dj_out = 0;
    foreach (ctx[c]) begin
      if (ctx[c].valid && mark_valid && ctx[c].group == mark_group) begin
        up_out = up_out || (!ctx[c].root && ctx[c].send);
        dj_out = dj_out || ctx[c].root;
        ctx[c].valid = 0;
        fold_cancels++;
        fold_free_cycle[ctx[c].group] = cycle;
      end
    end
    for (int i = 0; i < items.size(); i++) begin
      if ((mark_valid && items[i].group == mark_group) || items[i].left == 0) begin
        items.delete(i);
        i--;
      end else begin
        items[i].left--;
      end
    end
    if (fold_job_valid) begin
      foreach (ctx[c])
      if (ctx[c].valid && ctx[c].group == fold_job.group)
        $fatal(
            1,
            "%s: fold job for group %0d while its sum is on the way out",
            test_name,
            fold_job.group
        );
      if (fold_job.count) begin
        if (items.size() >= FOLD_ITEMS) $fatal(1, "%s: fold job without a free item", test_name);
        items.push_back('{group: fold_job.group, left: $urandom_range(0, item_life)});
      end
      if (fold_job.complete) begin
        int hit = -1;
        foreach (ctx[c]) if (!ctx[c].valid && hit < 0) hit = c;
        if (hit < 0) $fatal(1, "%s: completion without a free entry", test_name);
        ctx[hit] = '{
            valid: 1,
            group: fold_job.group,
            root: fold_job.root,
            send: fold_job.send,
            left: fold_delay
        };
      end
    end else if (!up_valid && !dj_valid && !up_out && !dj_out) begin
      // one output per cycle, and only when the engine leaves the outputs free
      foreach (ctx[c]) begin
        if (ctx[c].valid && ctx[c].left == 0 && !up_out && !dj_out) begin
          if (!ctx[c].root && ctx[c].send) begin
            if (!link_active[route_port()] || up_count == 0)
              $fatal(1, "%s: fold output without room in the link", test_name);
            up_count--;
            up_out = 1;
          end
          if (ctx[c].root) begin
            down_job_t job = '0;
            if (dj_queue.size() >= DJ_DEPTH) $fatal(1, "%s: fold down job overflow", test_name);
            job.kind = DJ_RELEASE;
            job.group = ctx[c].group;
            job.outcome = OUT_RELEASED;
            job.local_members = 1;
            dj_queue.push_back(job);
            dj_out = 1;
          end
          ctx[c].valid = 0;
          fold_outputs++;
          fold_free_cycle[ctx[c].group] = cycle;
        end
      end
    end
    foreach (ctx[c]) if (ctx[c].valid && ctx[c].left > 0) ctx[c].left--;

    free = 0;
    foreach (ctx[c]) if (!ctx[c].valid) free++;
    fold_done_free <= FOLD_DONE_FREE_W'(free);
    fold_item_free <= FOLD_ITEM_FREE_W'(FOLD_ITEMS - items.size());
    for (int c = 0; c < FOLD_DONE; c++) begin
      fold_done_busy[c]  <= ctx[c].valid;
      fold_done_group[c] <= ctx[c].group;
    end
    fold_retire_up <= up_out;
    fold_retire_dj <= dj_out;
  endtask

  // the sources as queues, popped on the scheduler's grant
  task automatic sources();
    if ((arr_pop && arr_q.size() == 0) || (sweep_pop && sweep_q.size() == 0) ||
        (cmd_pop && cmd_q.size() == 0))
      $fatal(1, "%s: pop of an empty source", test_name);
    foreach (rx_q[p]) begin
      if (rx_pop[p] && rx_q[p].size() == 0) $fatal(1, "%s: pop of an empty port", test_name);
      if (rx_pop[p] && claim_decision[p] != 0)
        $fatal(1, "%s: port %0d popped before the decision of its claim", test_name, p);
    end
    if (arr_pop) begin
      grant_q.push_back(arr_q.pop_front());
      grant_parent_q.push_back(0);
      grant_item_q.push_back('{default: '0, plan: RX_WHOLE});
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rx_pop[p] && rx_early[p]) begin
        // the head stays in the link until its decision cycle
        grant_q.push_back(bench_msg_event(p, rx_q[p][0].header, 1'b1));
        grant_parent_q.push_back(p >= NUM_CHILDREN);
        grant_item_q.push_back(rx_q[p][0]);
        claim_decision[p] = cycle + RX_EARLY_LAG;
      end else if (rx_pop[p]) begin
        rx_item_t item = rx_q[p].pop_front();
        grant_q.push_back(bench_msg_event(p, item.msg, 1'b0));
        grant_parent_q.push_back(p >= NUM_CHILDREN);
        grant_item_q.push_back(item);
      end
    end
    if (check_pop) begin
      tb_event_t e = '0;
      if (check_budget > 0) check_budget--;
      if (cycle - last_check_cycle > max_check_gap) max_check_gap = cycle - last_check_cycle;
      last_check_cycle = cycle;
      e.kind = EV_CHECK;
      e.group = check_group;
      grant_q.push_back(e);
      grant_parent_q.push_back(0);
      grant_item_q.push_back('{default: '0, plan: RX_WHOLE});
      check_next = (check_next + 1) % NUM_GROUPS;
    end
    if (sweep_pop) begin
      tb_event_t e = '0;
      e.kind  = EV_SWEEP;
      e.group = sweep_q.pop_front();
      grant_q.push_back(e);
      grant_parent_q.push_back(0);
      grant_item_q.push_back('{default: '0, plan: RX_WHOLE});
    end
    if (cmd_pop) begin
      grant_q.push_back(cmd_q.pop_front());
      grant_parent_q.push_back(0);
      grant_item_q.push_back('{default: '0, plan: RX_WHOLE});
    end
  endtask

  // the decision of a claim: a commit removes the head, a kill leaves it to come again whole,
  // at once when it was only late and after a replay when it failed its CRC
  task automatic decide_claims();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (claim_decision[p] != 0 && claim_decision[p] == cycle) begin
        claim_decision[p] = 0;
        if (rx_q[p][0].plan == RX_EARLY_COMMIT) begin
          void'(rx_q[p].pop_front());
        end else begin
          rx_hold_until[p] = cycle + ((rx_q[p][0].plan == RX_EARLY_LATE) ? longint
                                      '($urandom_range(1, 3)) : longint'($urandom_range(10, 40)));
          rx_q[p][0].plan = RX_WHOLE;
          rx_q[p][0].header = rx_q[p][0].msg;
          replays++;
        end
      end
    end
  endtask

  // the event entering the engine is the one popped a cycle earlier
  task automatic grants_in();
    if (ev_valid) begin
      pending_t p;
      bit parent;
      int source;
      ev_arrival_t arrival_fields;
      bit granted_fold;
      if (grant_q.size() != 1) $fatal(1, "%s: grant without exactly one pop", test_name);
      // the arrival's fold bit is the scheduler's own and is checked against the model at s2
      arrival_fields = ev_arrival_t'(ev.ctrl[EV_ARRIVAL_W-1:0]);
      granted_fold   = (ev.kind == EV_ARRIVE) && arrival_fields.fold;
      if (ev !== to_event(grant_q[0], granted_fold))
        $fatal(1, "%s: granted %p, popped %p", test_name, ev, grant_q[0]);
      parent = grant_parent_q.pop_front();
      if (ev_up !== (!parent && link_active[route_port()]))
        $fatal(1, "%s: up reservation %0d for a parent event %0d", test_name, ev_up, parent);
      if (!ev_dj) $fatal(1, "%s: event without a down-job reservation", test_name);
      foreach (ctx[c])
      if (ctx[c].valid && ctx[c].group == grant_q[0].group)
        $fatal(
            1,
            "%s: event on group %0d granted while its sum is on the way out",
            test_name,
            grant_q[0].group
        );
      p.ev   = grant_q.pop_front();
      p.fold = granted_fold;
      p.up   = ev_up;
      p.s0   = cycle;
      begin
        rx_item_t item = grant_item_q.pop_front();
        p.early = p.ev.early;
        p.kill  = p.early && item.plan != RX_EARLY_COMMIT;
        p.msg   = item.msg;
      end
      pend_q.push_back(p);
      grants++;
      if (p.ev.kind == EV_ARRIVE) arrival_grants++;
      source = source_index(p.ev);
      if (parent) begin
        parent_run++;
        if (parent_run > max_parent_run) max_parent_run = parent_run;
      end else if (source >= 0) begin
        parent_run = 0;
        if (track_gaps && source < NUM_RR_SOURCES) begin
          if (grants - last_grant_slot[source] > max_gap[source])
            max_gap[source] = grants - last_grant_slot[source];
          last_grant_slot[source] = grants;
        end
      end
    end else if (grant_q.size() != 0) begin
      $fatal(1, "%s: pop without a grant", test_name);
    end
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      monitor();
      grants_in();
      sources();
      decide_claims();
      run_model();
      emulate();
    end
    if (!rst_ni) begin
      fold_item_free  <= FOLD_ITEM_FREE_W'(FOLD_ITEMS);
      fold_done_free  <= FOLD_DONE_FREE_W'(FOLD_DONE);
      fold_done_busy  <= '0;
      fold_done_group <= '0;
      items.delete();
      fold_retire_up <= 1'b0;
      fold_retire_dj <= 1'b0;
    end
    if (flush_request) begin
      arr_q.delete();
      // a claimed head stays for its decision
      foreach (rx_q[p]) begin
        if (claim_decision[p] != 0) rx_q[p] = rx_q[p][0:0];
        else rx_q[p].delete();
      end
      sweep_q.delete();
      cmd_q.delete();
      flush_request = 0;
    end
    if (!rst_ni) tick <= '0;
    else if (cycle % TICK_DIV == 0) tick <= tick + 1'b1;
    arr_valid <= arr_q.size() != 0;
    arr_event <= arr_q.size() != 0 ? to_event(arr_q[0], 1'b0) : '0;
    // a claimed port shows nothing until its decision cycle, where a commit shows the whole
    // flit; the commit bit is noise in every other cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      msg_t noise;
      noise = '0;
      noise.operand = {$urandom, $urandom};
      rx_valid[p]  <= 1'b0;
      rx_early[p]  <= 1'b0;
      rx_commit[p] <= 1'($urandom);
      rx_msg[p]    <= noise;
      if (claim_decision[p] != 0) begin
        if (claim_decision[p] == cycle + 1) begin
          rx_commit[p] <= rx_q[p][0].plan == RX_EARLY_COMMIT;
          if (rx_q[p][0].plan == RX_EARLY_COMMIT) rx_msg[p] <= rx_q[p][0].msg;
        end
      end else if (rx_q[p].size() != 0 && rx_hold_until[p] <= cycle + 1) begin
        rx_valid[p] <= 1'b1;
        rx_early[p] <= rx_q[p][0].plan != RX_WHOLE;
        rx_msg[p]   <= (rx_q[p][0].plan != RX_WHOLE) ? rx_q[p][0].header : rx_q[p][0].msg;
      end
    end
    check_valid <= check_budget != 0;
    check_group <= GROUP_W'(check_next);
    sweep_valid <= sweep_q.size() != 0;
    sweep_group <= sweep_q.size() != 0 ? sweep_q[0] : '0;
    cmd_valid <= cmd_q.size() != 0;
    cmd_event <= cmd_q.size() != 0 ? to_event(cmd_q[0], 1'b0) : '0;
    up_free <= link_active[route_port()] ? SLOT_W'(up_count) : '0;
    dj_free <= DJ_FREE_W'(DJ_DEPTH - dj_queue.size());
    cycle <= cycle + 1;
  end

  always @(posedge clk_i) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "%s: watchdog expired at cycle %0d", test_name, cycle);
  end

  `include "engine_fold_tests.svh"
  `include "engine_early_tests.svh"
  `include "engine_operator_tests.svh"
  `include "engine_tests.svh"

endmodule
