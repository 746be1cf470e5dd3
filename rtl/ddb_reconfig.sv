`include "ddb_assert.svh"

module ddb_reconfig
  import ddb_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // group commands from the registers
    input  logic      csr_cmd_valid_i,
    input  event_t    csr_cmd_event_i,
    output logic      csr_cmd_pop_o,
    output logic      csr_resp_valid_o,
    output cmd_resp_t csr_resp_o,

    // group commands to the scheduler, answers from the engine
    output logic      cmd_valid_o,
    output event_t    cmd_event_o,
    input  logic      cmd_pop_i,
    input  logic      cmd_resp_valid_i,
    input  cmd_resp_t cmd_resp_i,

    // where the group's output can still be
    input  logic                             route_i,
    input  logic                             dj_valid_i,
    input  logic [DJ_FREE_W-1:0]             dj_free_i,
    output logic [  GROUP_W-1:0]             fold_group_o,
    input  logic                             fold_busy_i,
    input  logic [NUM_PORTS-1:0]             tx_valid_i,
    input  logic [NUM_PORTS-1:0]             tx_ready_i,
    input  logic [NUM_PORTS-1:0][SLOT_W-1:0] tx_free_i,
    input  logic [NUM_PORTS-1:0]             link_active_i,
    input  logic [NUM_PORTS-1:0]             link_down_i,

    output logic busy_o,
    output logic slots_full_o
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned RETRY_W = 5;

  typedef enum logic [2:0] {
    PATH_IDLE   = 3'd0,
    PATH_ENGINE = 3'd1,
    PATH_DRAIN  = 3'd2,
    PATH_KNOWN  = 3'd3,
    PATH_RETRY  = 3'd4,
    PATH_FULL   = 3'd5
  } path_e;

  typedef enum logic [2:0] {
    DRAIN_IDLE  = 3'd0,
    DRAIN_FOLD  = 3'd1,
    DRAIN_JOBS  = 3'd2,
    DRAIN_LINKS = 3'd3,
    DRAIN_ISSUE = 3'd4,
    DRAIN_WAIT  = 3'd5
  } drain_e;

  // wait of a command that starts an episode, for the group's fold work and fan-out jobs
  typedef enum logic [1:0] {
    START_IDLE  = 2'd0,
    START_FOLD  = 2'd1,
    START_JOBS  = 2'd2,
    START_READY = 2'd3
  } start_e;

  // a quiesce stays in its slot from acceptance until the group is QUIESCED
  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_WAIT  = 2'd1,
    SLOT_READY = 2'd2,
    SLOT_DRAIN = 2'd3
  } slot_state_e;

  typedef struct packed {
    slot_state_e             state;
    logic [GROUP_W-1:0]      group;
    logic [NUM_CHILDREN-1:0] child_mask;
    logic                    root;
  } slot_t;

  // command path
  path_e                                  path_q;
  path_e                                  path_d;
  logic                                   issued_quiesce_q;
  logic    [     GROUP_W-1:0]             issued_group_q;
  logic                                   present_drain;
  logic                                   present_retry;
  logic                                   present_known;
  logic                                   present_full;
  logic                                   present_csr;
  logic                                   csr_quiesce;
  logic                                   accepted;
  logic                                   waiting;
  logic                                   start;
  logic                                   finish;
  ev_cmd_t                                csr_cmd;
  event_t                                 drain_event;
  event_t                                 retry_event;

  // quiesce slots
  slot_t   [       SLOTS-1:0]             slot_q;
  slot_t   [       SLOTS-1:0]             slot_d;
  logic    [       SLOTS-1:0]             slot_free;
  logic    [       SLOTS-1:0]             slot_ready;
  logic    [       SLOTS-1:0]             slot_known;
  logic    [SLOT_INDEX_W-1:0]             free_index;
  logic    [SLOT_INDEX_W-1:0]             ready_index;
  logic    [SLOT_INDEX_W-1:0]             retry_index_q;
  logic    [SLOT_INDEX_W-1:0]             issued_slot_q;
  logic    [SLOT_INDEX_W-1:0]             drain_slot_q;
  logic    [     RETRY_W-1:0]             retry_timer_q;
  logic                                   retry_due;

  // drain
  drain_e                                 drain_q;
  drain_e                                 drain_d;
  logic    [     GROUP_W-1:0]             group_q;
  logic    [      PORT_W-1:0]             parent_port;
  logic    [   NUM_PORTS-1:0]             map_q;
  logic    [   NUM_PORTS-1:0]             map_d;
  logic    [   NUM_PORTS-1:0]             lost_q;
  logic    [   NUM_PORTS-1:0]             ports_left_q;
  logic    [   NUM_PORTS-1:0]             ports_left_d;
  logic    [   DJ_FREE_W-1:0]             jobs_used;
  logic    [   DJ_FREE_W-1:0]             jobs_after_q;
  logic    [   DJ_FREE_W-1:0]             jobs_after_d;
  logic                                   jobs_done;
  logic    [   NUM_PORTS-1:0][SLOT_W-1:0] flits_used;
  logic    [   NUM_PORTS-1:0][SLOT_W-1:0] flits_after_q;
  logic    [   NUM_PORTS-1:0][SLOT_W-1:0] flits_after_d;
  logic    [   NUM_PORTS-1:0]             port_done;

  // episode-start wait
  start_e                                 start_q;
  start_e                                 start_d;
  logic                                   csr_starts;
  logic                                   start_held;
  logic                                   start_fold_query;
  logic    [   DJ_FREE_W-1:0]             start_after_q;
  logic    [   DJ_FREE_W-1:0]             start_after_d;
  logic                                   start_jobs_done;

  // slot lookup
  always_comb begin
    free_index  = '0;
    ready_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      slot_free[i]  = slot_q[i].state == SLOT_FREE;
      slot_ready[i] = slot_q[i].state == SLOT_READY;
      slot_known[i] = !slot_free[i] && (slot_q[i].group == csr_cmd_event_i.group);
      if (slot_free[i]) begin
        free_index = SLOT_INDEX_W'(i);
      end
      if (slot_ready[i]) begin
        ready_index = SLOT_INDEX_W'(i);
      end
    end
  end

  // command path: one command at the engine at a time. Software goes first, the drain's final
  // command next, and a retry of a quiesce that waits for its release goes last.
  assign csr_cmd = ev_cmd_t'(csr_cmd_event_i.ctrl[EV_CMD_W-1:0]);
  assign csr_quiesce = csr_cmd_valid_i && (csr_cmd.cmd == CMD_QUIESCE);
  // a quiesce of a group already in a slot is answered here, because the engine would take
  // a second quiesce of a QUIESCING group for the drain's final command
  assign present_known = (path_q == PATH_IDLE) && csr_quiesce && |slot_known;
  // A quiesce of a fifth group is refused at once. A slot can wait for a release from the parent
  // that never comes, so holding the command could stall every register write.
  assign present_full = (path_q == PATH_IDLE) && csr_quiesce && !(|slot_known) && !(|slot_free);
  assign present_csr = (path_q == PATH_IDLE) && csr_cmd_valid_i && !present_known &&
      !present_full && !start_held;
  assign present_drain = (path_q == PATH_IDLE) && !present_csr && !present_known &&
      !present_full && (drain_q == DRAIN_ISSUE);
  assign retry_due = retry_timer_q == '1;
  assign present_retry = (path_q == PATH_IDLE) && !present_csr && !present_known &&
      !present_full && !present_drain && retry_due && (slot_q[retry_index_q].state == SLOT_WAIT);

  assign drain_event = cmd_event(group_q, CMD_QUIESCE, '0);
  assign retry_event = cmd_event(slot_q[retry_index_q].group, CMD_QUIESCE, '0);

  assign cmd_valid_o = present_csr || present_drain || present_retry;
  always_comb begin
    cmd_event_o = csr_cmd_event_i;
    if (present_drain) begin
      cmd_event_o = drain_event;
    end else if (present_retry) begin
      cmd_event_o = retry_event;
    end
  end
  assign csr_cmd_pop_o = present_known || present_full || (present_csr && cmd_pop_i);

  // a refused quiesce of an ACTIVE group means that its subtree is complete and waits for its
  // release, so software is told OKAY and the slot retries until the release or an abort
  assign waiting = !cmd_resp_i.ok && (cmd_resp_i.entry.state == GS_ACTIVE);
  assign accepted = cmd_resp_i.ok && (cmd_resp_i.entry.state == GS_QUIESCING);

  assign csr_resp_valid_o = ((path_q == PATH_ENGINE) && cmd_resp_valid_i) ||
      (path_q inside {PATH_KNOWN, PATH_FULL});
  always_comb begin
    csr_resp_o = cmd_resp_i;
    if (path_q inside {PATH_KNOWN, PATH_FULL}) begin
      csr_resp_o = '0;
      csr_resp_o.ok = path_q == PATH_KNOWN;
    end else if (issued_quiesce_q && waiting) begin
      csr_resp_o.ok = 1'b1;
    end
  end

  always_comb begin
    path_d = path_q;
    unique case (path_q)
      PATH_IDLE: begin
        if (present_known) begin
          path_d = PATH_KNOWN;
        end else if (present_full) begin
          path_d = PATH_FULL;
        end else if (present_csr && cmd_pop_i) begin
          path_d = PATH_ENGINE;
        end else if (present_drain && cmd_pop_i) begin
          path_d = PATH_DRAIN;
        end else if (present_retry && cmd_pop_i) begin
          path_d = PATH_RETRY;
        end
      end
      PATH_ENGINE, PATH_DRAIN, PATH_RETRY: begin
        if (cmd_resp_valid_i) begin
          path_d = PATH_IDLE;
        end
      end
      default: path_d = PATH_IDLE;
    endcase
  end

  assign finish = (path_q == PATH_DRAIN) && cmd_resp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= PATH_IDLE;
      issued_quiesce_q <= 1'b0;
      issued_group_q <= '0;
      issued_slot_q <= '0;
    end else begin
      path_q <= path_d;
      if (present_csr && cmd_pop_i) begin
        issued_quiesce_q <= csr_cmd.cmd == CMD_QUIESCE;
        issued_group_q   <= csr_cmd_event_i.group;
        issued_slot_q    <= free_index;
      end else if (present_retry && cmd_pop_i) begin
        issued_quiesce_q <= 1'b0;
        issued_group_q   <= slot_q[retry_index_q].group;
        issued_slot_q    <= retry_index_q;
      end
    end
  end

  // quiesce slots
  logic                    answer;
  logic                    drain_pick;
  logic [SLOT_INDEX_W-1:0] answer_slot;

  assign answer = cmd_resp_valid_i && (((path_q == PATH_ENGINE) && issued_quiesce_q) ||
      (path_q == PATH_RETRY));
  assign answer_slot = issued_slot_q;
  assign drain_pick = (drain_q == DRAIN_IDLE) && |slot_ready;
  assign start = drain_pick;

  always_comb begin
    slot_d = slot_q;
    if (answer) begin
      slot_d[answer_slot].group = issued_group_q;
      slot_d[answer_slot].child_mask = cmd_resp_i.entry.child_mask;
      slot_d[answer_slot].root = cmd_resp_i.entry.root;
      if (accepted) begin
        slot_d[answer_slot].state = SLOT_READY;
      end else if (waiting) begin
        slot_d[answer_slot].state = SLOT_WAIT;
      end else begin
        slot_d[answer_slot].state = SLOT_FREE;
      end
    end
    if (drain_pick) begin
      slot_d[ready_index].state = SLOT_DRAIN;
    end
    if (finish) begin
      slot_d[drain_slot_q].state = SLOT_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      retry_index_q <= '0;
      retry_timer_q <= '0;
      drain_slot_q <= '0;
    end else begin
      slot_q <= slot_d;
      if (drain_pick) begin
        drain_slot_q <= ready_index;
      end

      // retries are paced, so that a waiting quiesce takes few engine slots
      if (present_retry && cmd_pop_i) begin
        retry_timer_q <= '0;
        retry_index_q <= retry_index_q + SLOT_INDEX_W'(1);
      end else if (!retry_due) begin
        retry_timer_q <= retry_timer_q + RETRY_W'(1);
      end else if (slot_q[retry_index_q].state != SLOT_WAIT) begin
        retry_index_q <= retry_index_q + SLOT_INDEX_W'(1);
      end
    end
  end

  // ports of the group's map, taken from the entry as the quiesce wrote it
  assign parent_port = (BACKUP_EN && route_i) ? PORT_W'(PORT_BACKUP) : PORT_W'(PORT_PARENT);

  always_comb begin
    map_d = '0;
    map_d[NUM_CHILDREN-1:0] = slot_q[ready_index].child_mask;
    if (!slot_q[ready_index].root) begin
      map_d[parent_port] = 1'b1;
    end
  end

  // fold work of the group being drained, or else of a command's group
  assign start_fold_query = drain_q != DRAIN_FOLD;
  assign fold_group_o = start_fold_query ? csr_cmd_event_i.group : group_q;

  // Jobs and flits leave in order, so the ones present at the snapshot are gone once the queue
  // holds no more than what was added after it. Neither the fan-out nor the links report pops.
  assign jobs_used = DJ_FREE_W'(DJ_DEPTH) - dj_free_i;
  assign jobs_done = jobs_used <= jobs_after_q;
  assign jobs_after_d = (jobs_after_q == DJ_FREE_W'(DJ_DEPTH)) ? jobs_after_q :
      jobs_after_q + DJ_FREE_W'(dj_valid_i);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      flits_used[p] = SLOT_W'(REPLAY_DEPTH) - tx_free_i[p];
      port_done[p] = lost_q[p] || !link_active_i[p] || link_down_i[p] ||
          (flits_used[p] <= flits_after_q[p]);
      flits_after_d[p] = flits_after_q[p];
      if ((flits_after_q[p] != SLOT_W'(REPLAY_DEPTH)) && tx_valid_i[p] && tx_ready_i[p]) begin
        flits_after_d[p] = flits_after_q[p] + SLOT_W'(1);
      end
    end
  end

  always_comb begin
    drain_d = drain_q;
    ports_left_d = ports_left_q;
    unique case (drain_q)
      DRAIN_IDLE: begin
        if (start) begin
          drain_d = DRAIN_FOLD;
        end
      end
      DRAIN_FOLD: begin
        if (!fold_busy_i) begin
          drain_d = DRAIN_JOBS;
        end
      end
      DRAIN_JOBS: begin
        if (jobs_done) begin
          drain_d = DRAIN_LINKS;
          ports_left_d = map_q & ~lost_q;
        end
      end
      DRAIN_LINKS: begin
        ports_left_d = ports_left_q & ~port_done;
        if (ports_left_d == '0) begin
          drain_d = DRAIN_ISSUE;
        end
      end
      DRAIN_ISSUE: begin
        if (present_drain && cmd_pop_i) begin
          drain_d = DRAIN_WAIT;
        end
      end
      DRAIN_WAIT: begin
        if (finish) begin
          drain_d = DRAIN_IDLE;
        end
      end
      default: drain_d = DRAIN_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= DRAIN_IDLE;
      group_q <= '0;
      map_q <= '0;
      lost_q <= '0;
      ports_left_q <= '0;
      jobs_after_q <= '0;
      flits_after_q <= '0;
    end else begin
      drain_q <= drain_d;
      ports_left_q <= ports_left_d;
      if (start) begin
        group_q <= slot_q[ready_index].group;
        map_q   <= map_d;
      end

      // a port that goes down or retrains has dropped its flits, so it counts as drained
      if (start) begin
        lost_q <= '0;
      end else if (drain_q != DRAIN_IDLE) begin
        lost_q <= lost_q | ~link_active_i | link_down_i;
      end

      // flits and jobs added after each snapshot
      jobs_after_q  <= (drain_q == DRAIN_JOBS) ? jobs_after_d : '0;
      flits_after_q <= (drain_q == DRAIN_LINKS) ? flits_after_d : '0;
    end
  end

  // A command that starts an episode, or sets the epoch that the next one takes, waits until
  // the group has no fold work and the fan-out jobs queued at that point have left. An abort
  // that waits there still holds counted members, and after CMD_SET_EPOCH it would match
  // members of the new episode.
  assign csr_starts = csr_cmd_valid_i &&
      (csr_cmd.cmd inside {CMD_ENABLE, CMD_REENABLE, CMD_REARM, CMD_SET_EPOCH});
  assign start_held = csr_starts && (start_q != START_READY);

  assign start_jobs_done = jobs_used <= start_after_q;
  assign start_after_d = (start_after_q == DJ_FREE_W'(DJ_DEPTH)) ? start_after_q :
      start_after_q + DJ_FREE_W'(dj_valid_i);

  always_comb begin
    start_d = start_q;
    unique case (start_q)
      START_IDLE: begin
        if (csr_starts) begin
          start_d = START_FOLD;
        end
      end
      START_FOLD: begin
        if (start_fold_query && !fold_busy_i) begin
          start_d = START_JOBS;
        end
      end
      START_JOBS: begin
        if (start_jobs_done) begin
          start_d = START_READY;
        end
      end
      START_READY: begin
        if (csr_cmd_pop_o) begin
          start_d = START_IDLE;
        end
      end
      default: start_d = START_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= START_IDLE;
      start_after_q <= '0;
    end else begin
      start_q <= start_d;
      start_after_q <= (start_q == START_JOBS) ? start_after_d : '0;
    end
  end

  assign busy_o = (drain_q != DRAIN_IDLE) || !(&slot_free);
  assign slots_full_o = !(|slot_free);

  logic unused_csr_cmd;
  assign unused_csr_cmd = ^csr_cmd;

  // checks
  `DDB_ASSERT(a_pop_valid, cmd_pop_i |-> cmd_valid_o)
  `DDB_ASSERT(a_cmd_kind, cmd_valid_o |-> (cmd_event_o.kind == EV_CMD))
  `DDB_ASSERT(a_resp_expected,
              cmd_resp_valid_i |-> (path_q inside {PATH_ENGINE, PATH_DRAIN, PATH_RETRY}))
  `DDB_ASSERT(a_one_drain, start |-> (drain_q == DRAIN_IDLE))
  `DDB_ASSERT(a_slot_for_quiesce, (present_csr && csr_quiesce) |-> |slot_free)
  `DDB_ASSERT(a_full_refused, present_full |=> (csr_resp_valid_o && !csr_resp_o.ok))
  `DDB_ASSERT(a_full_alone, present_full |-> !cmd_valid_o)
  `DDB_ASSERT(a_full_status, (path_q == PATH_FULL) |-> slots_full_o)
  `DDB_ASSERT(
      a_answer_slot_free,
      (present_csr && csr_quiesce && cmd_pop_i) |=> (slot_q[issued_slot_q].state == SLOT_FREE))
  `DDB_ASSERT(a_drain_slot, (drain_q != DRAIN_IDLE) |-> (slot_q[drain_slot_q].state == SLOT_DRAIN))
  `DDB_ASSERT(a_finish_quiesced,
              finish |-> (cmd_resp_i.ok && (cmd_resp_i.entry.state == GS_QUIESCED)))
  `DDB_ASSERT(a_finish_waited, finish |-> (drain_q == DRAIN_WAIT))
  `DDB_ASSERT(a_drain_issue_held, (drain_q == DRAIN_ISSUE) |-> (path_q != PATH_DRAIN))
  `DDB_ASSERT(a_start_waited, (present_csr && csr_starts) |-> (start_q == START_READY))
  `DDB_ASSERT(a_start_for_command, (start_q != START_IDLE) |-> csr_starts)
  `DDB_ASSERT_KNOWN(a_known_outputs, {cmd_valid_o, csr_cmd_pop_o, csr_resp_valid_o, busy_o})
  `DDB_ASSERT_KNOWN(a_full_known, slots_full_o)
  `DDB_COVER(c_waits_for_release, answer && waiting)
  `DDB_COVER(c_quiesce_refused_full, present_full)
  `DDB_COVER(c_two_quiesced, $countones(~slot_free) > 1)
  `DDB_COVER(c_port_lost,
             (drain_q == DRAIN_LINKS) && |(ports_left_q & (~link_active_i | link_down_i)))
  `DDB_COVER(c_wait_acks, (drain_q == DRAIN_LINKS) && |(ports_left_q & ~port_done))
  `DDB_COVER(c_start_waits_fold, (start_q == START_FOLD) && start_fold_query && fold_busy_i)
  `DDB_COVER(c_start_waits_drain_query, (start_q == START_FOLD) && !start_fold_query)
  `DDB_COVER(c_start_waits_jobs, (start_q == START_JOBS) && !start_jobs_done)

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot_check
    for (genvar j = i + 1; j < SLOTS; j++) begin : g_unique
      `DDB_ASSERT(a_slot_group_unique,
                  !slot_free[i] && !slot_free[j] |-> slot_q[i].group != slot_q[j].group)
    end
  end

endmodule
