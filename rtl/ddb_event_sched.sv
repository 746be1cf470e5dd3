`include "ddb_assert.svh"

module ddb_event_sched
  import ddb_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    // local arrivals
    input  logic   arr_valid_i,
    input  event_t arr_event_i,
    output logic   arr_pop_o,

    // link receive buffers
    input  logic [NUM_PORTS-1:0] rx_valid_i,
    input  logic [NUM_PORTS-1:0] rx_early_i,
    input  msg_t [NUM_PORTS-1:0] rx_msg_i,
    output logic [NUM_PORTS-1:0] rx_pop_o,

    // timeout scan and link-fault sweep
    input  logic               check_valid_i,
    input  logic [GROUP_W-1:0] check_group_i,
    output logic               check_pop_o,
    input  logic               sweep_valid_i,
    input  logic [GROUP_W-1:0] sweep_group_i,
    output logic               sweep_pop_o,

    // group commands
    input  logic      cmd_valid_i,
    input  event_t    cmd_event_i,
    output logic      cmd_pop_o,
    input  logic      cmd_resp_valid_i,
    input  cmd_resp_t cmd_resp_i,

    // room for engine outputs
    input logic [   SLOT_W-1:0] up_free_i,
    input logic [DJ_FREE_W-1:0] dj_free_i,
    input logic                 route_i,
    input logic [NUM_PORTS-1:0] link_active_i,
    input logic                 retire_up_i,
    input logic                 retire_dj_i,

    // fold sequencer
    input logic [FOLD_ITEM_FREE_W-1:0]              fold_item_free_i,
    input logic [FOLD_DONE_FREE_W-1:0]              fold_done_free_i,
    input logic [       FOLD_DONE-1:0]              fold_done_busy_i,
    input logic [       FOLD_DONE-1:0][GROUP_W-1:0] fold_done_group_i,
    input logic                                     fold_job_valid_i,
    input logic                                     fold_job_complete_i,
    input logic [         GROUP_W-1:0]              fold_job_group_i,
    input logic                                     fold_retire_up_i,
    input logic                                     fold_retire_dj_i,

    // group and count of the engine's latest table write, and the count its s1 event read
    input logic [  GROUP_W-1:0] report_group_i,
    input logic [MISSING_W-1:0] report_missing_i,
    input logic [MISSING_W-1:0] read_missing_i,

    // engine
    output logic   ev_valid_o,
    output event_t ev_o,
    output logic   ev_up_o,
    output logic   ev_dj_o,
    output logic   ev_open_o
);

  localparam int unsigned SRC_ARRIVE = 0;
  localparam int unsigned SRC_CHILD = 1;
  localparam int unsigned SRC_SWEEP = SRC_CHILD + NUM_CHILDREN;
  localparam int unsigned SRC_CMD = SRC_SWEEP + 1;
  localparam int unsigned NUM_SOURCES = SRC_CMD + 1;
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam int unsigned NUM_PARENTS = NUM_PORTS - NUM_CHILDREN;
  localparam int unsigned PARENT_BURST = 8;
  localparam int unsigned BURST_W = $clog2(PARENT_BURST + 1);
  localparam int unsigned STARVE_W = $clog2(SCAN_FORCE_CYCLES + 1);
  // a grant reaches the fold sequencer four cycles later, at s3
  localparam int unsigned FOLD_LAG = 4;
  localparam int unsigned SRC_PARENT = NUM_SOURCES;
  localparam int unsigned SRC_CHECK = SRC_PARENT + NUM_PARENTS;
  localparam int unsigned NUM_GROUPED = SRC_CHECK + 1;
  localparam int unsigned FOLD_RESV_W = $clog2(FOLD_LAG + 1);
  // fold bits in rows of 16, each row written through its own clock gate
  localparam int unsigned FOLD_ROW_W = (NUM_GROUPS < 16) ? NUM_GROUPS : 16;
  localparam int unsigned FOLD_ROWS = NUM_GROUPS / FOLD_ROW_W;
  localparam int unsigned FOLD_BIT_W = $clog2(FOLD_ROW_W);
  localparam int unsigned FOLD_ROW_IDX_W = (FOLD_ROWS > 1) ? $clog2(FOLD_ROWS) : 1;

  typedef struct packed {
    logic valid;
    logic write;
  } cmd_track_t;

  logic                                          slot_q;
  logic        [     BURST_W-1:0]                burst_q;
  logic        [     BURST_W-1:0]                burst_d;
  logic        [    STARVE_W-1:0]                starve_q;
  logic        [    STARVE_W-1:0]                starve_d;
  logic        [    SOURCE_W-1:0]                next_q;
  logic        [    SOURCE_W-1:0]                next_d;
  logic                                          parent_next_q;
  logic                                          parent_next_d;
  logic        [      SLOT_W-1:0]                up_resv_q;
  logic        [      SLOT_W-1:0]                up_resv_d;
  logic        [   DJ_FREE_W-1:0]                dj_resv_q;
  logic        [   DJ_FREE_W-1:0]                dj_resv_d;
  logic                                          ev_valid_q;
  event_t                                        ev_q;
  event_t                                        ev_d;
  logic                                          ev_up_q;
  logic                                          ev_up_d;
  logic                                          ev_dj_q;
  logic                                          ev_open_q;
  logic                                          ev_open_d;

  logic                                          route_active;
  logic                                          up_room;
  logic                                          dj_room;
  logic                                          full_room;
  logic                                          slot;
  logic                                          force_check;

  logic        [ NUM_SOURCES-1:0]                other_request;
  logic        [ NUM_SOURCES-1:0]                other_ready;
  logic        [ NUM_SOURCES-1:0]                other_above;
  logic        [ NUM_SOURCES-1:0]                other_candidates;
  logic        [ NUM_SOURCES-1:0]                other_pick;
  logic        [ NUM_PARENTS-1:0]                parent_ready;
  logic        [ NUM_PARENTS-1:0]                parent_pick;
  logic                                          check_ready;

  // fold work
  logic        [ NUM_GROUPED-1:0][  GROUP_W-1:0] source_group;
  logic        [ NUM_GROUPED-1:0]                source_held;
  logic        [    FOLD_LAG-1:0]                item_resv_q;
  logic        [    FOLD_LAG-1:0]                done_resv_q;
  logic        [             1:0]                granted_q;
  logic        [ FOLD_RESV_W-1:0]                item_resv;
  logic        [ FOLD_RESV_W-1:0]                done_resv;
  logic                                          item_room;
  logic                                          done_room;
  logic                                          item_need;
  logic                                          done_need;

  // latest grant and the engine's count before it
  ev_msg_t                                       prev_msg;
  ev_arrival_t                                   prev_arrival;
  ev_cmd_t                                       prev_cmd;
  logic                                          prev_counts;
  logic                                          prev_write;
  logic                                          report_prev;
  logic                                          prev_open;
  logic        [ NUM_GROUPED-1:0]                after_prev;
  logic        [ NUM_SOURCES-1:0]                source_open;
  logic        [   FOLD_DONE-1:0]                done_pending;
  logic        [   FOLD_DONE-1:0][  GROUP_W-1:0] done_group;

  // fold bit of every group (FADD, BADD or HADD), read only for the arrival at the head of the
  // queue
  cmd_track_t  [    FOLD_LAG-1:0]                cmd_track_q;
  cmd_track_t                                    cmd_track_d;
  logic                                          fold_write_q;
  logic                                          arr_fold;
  logic                                          arr_behind_write;
  ev_arrival_t                                   arr_fields;
  ev_cmd_t                                       cmd_fields;
  logic        [ NUM_SOURCES-1:0]                source_fold;
  logic                                          prev_fold;
  logic        [ NUM_SOURCES-1:0]                source_item;
  logic        [ NUM_SOURCES-1:0]                source_done;

  logic        [   NUM_PORTS-1:0]                port_pick;
  logic                                          grant_check;
  logic                                          grant_parent;
  logic                                          grant_other;
  logic                                          grant;

  // early heads claimed and not yet decided
  logic        [RX_EARLY_LAG-1:0][NUM_PORTS-1:0] claim_q;
  logic        [   NUM_PORTS-1:0]                claimed;
  logic        [   NUM_PORTS-1:0]                undecided;
  logic        [   NUM_PORTS-1:0]                rx_offered;

  // A port whose early head was popped is not offered again until its decision cycle is over.
  // The link holds the head back as well, and the decision cycle is never a grant slot.
  always_comb begin
    undecided = '0;
    for (int stage = 0; stage < RX_EARLY_LAG - 1; stage++) begin
      undecided = undecided | claim_q[stage];
    end
    claimed = undecided | claim_q[RX_EARLY_LAG-1];
  end

  assign rx_offered = rx_valid_i & ~claimed;

  // room for outputs
  assign route_active = (BACKUP_EN && route_i) ? link_active_i[PORT_BACKUP] :
      link_active_i[PORT_PARENT];
  assign up_room = !route_active || (up_free_i > up_resv_q);
  assign dj_room = dj_free_i > dj_resv_q;
  assign full_room = up_room && dj_room;

  // requests
  always_comb begin
    other_request = '0;
    other_request[SRC_ARRIVE] = arr_valid_i;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      other_request[SRC_CHILD+child] = rx_offered[child];
    end
    other_request[SRC_SWEEP] = sweep_valid_i;
    other_request[SRC_CMD]   = cmd_valid_i;
  end

  // groups of the waiting events
  always_comb begin
    source_group = '0;
    source_group[SRC_ARRIVE] = arr_event_i.group;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      source_group[SRC_CHILD+child] = rx_msg_i[child].group[GROUP_W-1:0];
    end
    source_group[SRC_SWEEP] = sweep_group_i;
    source_group[SRC_CMD] = cmd_event_i.group;
    source_group[SRC_PARENT] = rx_msg_i[PORT_PARENT].group[GROUP_W-1:0];
    source_group[SRC_PARENT+1] = rx_msg_i[PORT_BACKUP].group[GROUP_W-1:0];
    source_group[SRC_CHECK] = check_group_i;
  end

  // latest grant
  assign prev_msg = ev_msg_t'(ev_q.ctrl[EV_MSG_W-1:0]);
  assign prev_counts = (ev_q.kind == EV_ARRIVE) ||
      ((ev_q.kind == EV_MSG) && (prev_msg.ftype == FLIT_ARRIVE));
  assign prev_cmd = ev_cmd_t'(ev_q.ctrl[EV_CMD_W-1:0]);
  assign prev_write = (ev_q.kind == EV_CMD) && (prev_cmd.cmd == CMD_WRITE);

  always_comb begin
    for (int source = 0; source < NUM_GROUPED; source++) begin
      after_prev[source] = ev_q.group == source_group[source];
    end
  end

  // The engine reports the group and count of the latest event that wrote the table, from its
  // combine stage, so in a grant slot the report covers the events granted four or more cycles
  // earlier. The latest grant, two cycles old, is in its s1, and the engine gives the count that
  // it read there, forwarding included. A grant that read two or more missing sources cannot have
  // completed its group. Only arrivals and child ARRIVEs complete a group.
  assign report_prev = report_group_i == ev_q.group;
  assign prev_open   = !prev_counts || (read_missing_i >= MISSING_W'(2));

  // A source cannot complete its group when the count it will read is two or more. That count is
  // the report when the latest grant is four or more cycles old, and at least one less than the
  // count read by a counting grant two cycles earlier.
  always_comb begin
    source_open = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      source_open[source] = after_prev[source] &&
          (granted_q[1] ? (prev_counts && (read_missing_i >= MISSING_W'(3))) :
                          (report_prev && (report_missing_i >= MISSING_W'(2))));
    end
  end

  // The arrival's fold bit is exact only once every WRITE granted before it has its response in
  // the array. A WRITE may yet be refused, so the arrival waits for the response instead of
  // guessing the outcome. A WRITE at s3 that was accepted is the reported event, and one that was
  // refused changes no bit.
  assign arr_behind_write =
      (granted_q[1] && prev_write && after_prev[SRC_ARRIVE]) ||
      (cmd_track_q[FOLD_LAG-1].write && (report_group_i == arr_event_i.group));

  // The response of a WRITE is written into the array in the cycle after it, which is never a
  // grant slot, through the read port of the arrival. A row is read, has its bit replaced and is
  // written back whole.
  // The row gates also open during reset, because simulation applies an asynchronous reset only on
  // its falling edge, which never comes when reset starts low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_write_q <= 1'b0;
    end else begin
      fold_write_q <= FP32_EN && cmd_resp_valid_i && cmd_resp_i.ok && cmd_track_q[FOLD_LAG-1].write;
    end
  end

  if (FP32_EN) begin : g_fold
    logic [       GROUP_W-1:0] write_group_q;
    logic                      write_bit_q;
    logic [       GROUP_W-1:0] address;
    logic [FOLD_ROW_IDX_W-1:0] row_index;
    logic [    FOLD_BIT_W-1:0] bit_index;
    logic [    FOLD_ROW_W-1:0] rows          [FOLD_ROWS];
    logic [    FOLD_ROW_W-1:0] row_read;
    logic [    FOLD_ROW_W-1:0] row_write;

    always_ff @(posedge clk_i) begin
      write_group_q <= report_group_i;
      write_bit_q   <= op_fold_fmt(cmd_resp_i.entry.op) != FOLD_NONE;
    end

    assign address   = fold_write_q ? write_group_q : arr_event_i.group;
    assign row_index = FOLD_ROW_IDX_W'(address >> FOLD_BIT_W);
    assign bit_index = FOLD_BIT_W'(address);
    assign row_read  = rows[row_index];

    always_comb begin
      row_write = row_read;
      row_write[bit_index] = write_bit_q;
    end

    for (genvar row = 0; row < FOLD_ROWS; row++) begin : g_row
      logic                  row_clk;
      logic [FOLD_ROW_W-1:0] row_q;

      ddb_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     ((fold_write_q && (row_index == FOLD_ROW_IDX_W'(row))) || !rst_ni),
          .test_en_i(1'b0),
          .clk_o    (row_clk)
      );

      always_ff @(posedge row_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else begin
          row_q <= row_write;
        end
      end

      assign rows[row] = row_q;
    end

    assign arr_fold = row_read[bit_index];
  end else begin : g_no_fold
    assign arr_fold = 1'b0;
  end

  // a child ARRIVE brings its own fold bit, from the format its receive store kept
  always_comb begin
    source_fold = '0;
    source_fold[SRC_ARRIVE] = arr_fold;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      source_fold[SRC_CHILD+child] = FP32_EN && (op_fold_fmt(rx_msg_i[child].op) != FOLD_NONE);
    end
  end

  // An event can complete a fold group only when it carries the fold bit itself, because the
  // local arrival's bit is the group's own and a child ARRIVE without it aborts the group. The bit
  // of the latest grant therefore tells whether its group may be a fold group.
  assign prev_arrival = ev_arrival_t'(ev_q.ctrl[EV_ARRIVAL_W-1:0]);
  assign prev_fold = (ev_q.kind == EV_ARRIVE) ? prev_arrival.fold :
      (prev_msg.fmt != FOLD_NONE);

  // An event waits while its group has a completion in the fold sequencer, so that nothing
  // overtakes the fold's output. Completion entries exist only for fold groups, so the match needs
  // no operator. The completion becomes visible in the sequencer only a cycle after s3, so the
  // completing job itself is matched too. Every event also waits behind an event with the fold bit
  // granted two cycles earlier on its group, which the engine may have found complete without the
  // sequencer knowing yet. That covers an integer ARRIVE or one of another format, which aborts a
  // fold group for its operator, and an arrival from outside the group. Work items never hold a
  // group.
  // A completing job at s3 always has an entry free for it, so it is matched in place of a free one.
  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      done_pending[e] = fold_done_busy_i[e] || (fold_job_valid_i && fold_job_complete_i);
      done_group[e]   = fold_done_busy_i[e] ? fold_done_group_i[e] : fold_job_group_i;
    end
  end

  always_comb begin
    source_held = '0;
    for (int source = 0; source < NUM_GROUPED; source++) begin
      logic complete_hit;
      logic behind;
      complete_hit = 1'b0;
      for (int e = 0; e < FOLD_DONE; e++) begin
        if (done_pending[e] && (done_group[e] == source_group[source])) begin
          complete_hit = 1'b1;
        end
      end
      behind = granted_q[1] && after_prev[source] && prev_fold && !prev_open;
      source_held[source] = FP32_EN && (complete_hit || behind);
    end
    source_held[SRC_ARRIVE] = source_held[SRC_ARRIVE] || (FP32_EN && arr_behind_write);
  end

  // A counted member of a fold group needs a work item, and a counted source with the fold bit
  // that may complete the episode needs a completion entry. Both are reserved from the grant until
  // the job reaches the sequencer at s3.
  // In the last stage the job is at the sequencer, and only a completing job keeps its entry.
  always_comb begin
    item_resv = '0;
    done_resv = '0;
    for (int stage = 0; stage < FOLD_LAG - 1; stage++) begin
      item_resv = item_resv + FOLD_RESV_W'(item_resv_q[stage]);
      done_resv = done_resv + FOLD_RESV_W'(done_resv_q[stage]);
    end
    item_resv = item_resv + FOLD_RESV_W'(item_resv_q[FOLD_LAG-1] && fold_job_valid_i);
    done_resv = done_resv + FOLD_RESV_W'(done_resv_q[FOLD_LAG-1] && fold_job_valid_i &&
                                          fold_job_complete_i);
  end

  assign item_room = !FP32_EN || (32'(fold_item_free_i) > 32'(item_resv));
  assign done_room = !FP32_EN || (32'(fold_done_free_i) > 32'(done_resv));

  always_comb begin
    source_item = '0;
    source_done = '0;
    source_item[SRC_ARRIVE] = arr_fold;
    source_done[SRC_ARRIVE] = arr_fold && !source_open[SRC_ARRIVE];
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      source_done[SRC_CHILD+child] = source_fold[SRC_CHILD+child] &&
          (rx_msg_i[child].ftype == FLIT_ARRIVE) && !source_open[SRC_CHILD+child];
    end
  end

  always_comb begin
    other_ready = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      other_ready[source] = full_room && other_request[source] && !source_held[source] &&
          (item_room || !source_item[source]) && (done_room || !source_done[source]);
    end
  end

  assign parent_ready[0] = rx_offered[PORT_PARENT] && dj_room && !source_held[SRC_PARENT];
  assign parent_ready[1] = BACKUP_EN && rx_offered[PORT_BACKUP] && dj_room &&
      !source_held[SRC_PARENT+1];
  assign check_ready = check_valid_i && full_room && !source_held[SRC_CHECK];

  // round robin over the other sources
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      other_above[source] = other_ready[source] && (SOURCE_W'(source) >= next_q);
    end
  end

  assign other_candidates = (|other_above) ? other_above : other_ready;
  assign other_pick = other_candidates & (~other_candidates + NUM_SOURCES'(1));

  always_comb begin
    parent_pick = parent_ready;
    if (&parent_ready) begin
      parent_pick = parent_next_q ? 2'b10 : 2'b01;
    end
  end

  // grant, one event every second cycle
  assign slot = slot_q && init_done_i;
  assign force_check = starve_q == STARVE_W'(SCAN_FORCE_CYCLES);

  assign grant_check = slot && check_ready && (force_check || (!(|parent_ready) && !(|other_ready)));
  assign grant_parent = slot && !grant_check && (|parent_ready) &&
      !((burst_q == BURST_W'(PARENT_BURST)) && (|other_ready));
  assign grant_other = slot && !grant_check && !grant_parent && (|other_ready);
  assign grant = grant_check || grant_parent || grant_other;

  // pops
  assign arr_pop_o = grant_other && other_pick[SRC_ARRIVE];
  assign sweep_pop_o = grant_other && other_pick[SRC_SWEEP];
  assign cmd_pop_o = grant_other && other_pick[SRC_CMD];
  assign check_pop_o = grant_check;

  assign rx_pop_o = port_pick;

  always_comb begin
    arr_fields = ev_arrival_t'(arr_event_i.ctrl[EV_ARRIVAL_W-1:0]);
    arr_fields.fold = arr_fold;
  end

  // granted event, an and-or over one-hot selects because ev_q loads only in a grant
  always_comb begin
    port_pick = '0;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      port_pick[child] = grant_other && other_pick[SRC_CHILD+child];
    end
    port_pick[PORT_PARENT] = grant_parent && parent_pick[0];
    port_pick[PORT_BACKUP] = grant_parent && parent_pick[1];
  end

  always_comb begin
    event_t check_event;
    event_t sweep_event;
    event_t queued_arrival;

    check_event = '0;
    check_event.kind = EV_CHECK;
    check_event.group = check_group_i;
    sweep_event = '0;
    sweep_event.kind = EV_SWEEP;
    sweep_event.group = sweep_group_i;
    queued_arrival = arr_event_i;
    queued_arrival.ctrl = EV_CTRL_W'(arr_fields);

    ev_d = ({$bits(event_t) {grant_check}} & check_event) |
        ({$bits(event_t) {grant_other && other_pick[SRC_ARRIVE]}} & queued_arrival) |
        ({$bits(event_t) {grant_other && other_pick[SRC_SWEEP]}} & sweep_event) |
        ({$bits(event_t) {grant_other && other_pick[SRC_CMD]}} & cmd_event_i);
    for (int port = 0; port < NUM_PORTS; port++) begin
      ev_d = ev_d | ({$bits(event_t) {port_pick[port]}} &
                     msg_event(PORT_W'(port), rx_early_i[port], rx_msg_i[port]));
    end
  end

  assign ev_up_d = !grant_parent && route_active;
  assign ev_open_d = grant_other && (|(other_pick & source_open));
  assign item_need = grant_other && (|(other_pick & source_item));
  assign done_need = grant_other && (|(other_pick & source_done));

  assign cmd_fields = ev_cmd_t'(cmd_event_i.ctrl[EV_CMD_W-1:0]);

  // commands in flight, whose responses carry the group's operator in grant order
  always_comb begin
    cmd_track_d = '0;
    cmd_track_d.valid = grant_other && other_pick[SRC_CMD];
    cmd_track_d.write = cmd_track_d.valid && (cmd_fields.cmd == CMD_WRITE);
  end

  // arbitration state
  always_comb begin
    // a check leaves the burst count alone, so a forced check cannot lengthen the wait of others
    burst_d = burst_q;
    if (grant_parent) begin
      if (burst_q != BURST_W'(PARENT_BURST)) begin
        burst_d = burst_q + BURST_W'(1);
      end
    end else if (grant_other) begin
      burst_d = '0;
    end

    starve_d = starve_q;
    if (!check_valid_i || check_pop_o) begin
      starve_d = '0;
    end else if (!force_check) begin
      starve_d = starve_q + STARVE_W'(1);
    end

    next_d = next_q;
    if (grant_other) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (other_pick[source]) begin
          next_d = (source == NUM_SOURCES - 1) ? '0 : SOURCE_W'(source + 1);
        end
      end
    end

    parent_next_d = parent_next_q;
    if (grant_parent) begin
      parent_next_d = parent_pick[0];
    end
  end

  // reservations, released when the event retires
  always_comb begin
    up_resv_d = up_resv_q;
    if (grant && ev_up_d) begin
      up_resv_d = up_resv_d + SLOT_W'(1);
    end
    up_resv_d = up_resv_d - SLOT_W'(retire_up_i) - SLOT_W'(fold_retire_up_i);

    dj_resv_d = dj_resv_q;
    if (grant) begin
      dj_resv_d = dj_resv_d + DJ_FREE_W'(1);
    end
    dj_resv_d = dj_resv_d - DJ_FREE_W'(retire_dj_i) - DJ_FREE_W'(fold_retire_dj_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
      burst_q <= '0;
      starve_q <= '0;
      next_q <= '0;
      parent_next_q <= 1'b0;
      up_resv_q <= '0;
      dj_resv_q <= '0;
      ev_valid_q <= 1'b0;
      ev_q <= '0;
      ev_up_q <= 1'b0;
      ev_dj_q <= 1'b0;
      ev_open_q <= 1'b0;
      item_resv_q <= '0;
      done_resv_q <= '0;
      granted_q <= '0;
      cmd_track_q <= '0;
      claim_q <= '0;
    end else begin
      claim_q <= {claim_q[RX_EARLY_LAG-2:0], rx_pop_o & rx_early_i};
      item_resv_q <= {item_resv_q[FOLD_LAG-2:0], item_need};
      done_resv_q <= {done_resv_q[FOLD_LAG-2:0], done_need};
      cmd_track_q <= {cmd_track_q[FOLD_LAG-2:0], cmd_track_d};
      granted_q <= {granted_q[0], grant};
      slot_q <= !slot_q;
      burst_q <= burst_d;
      starve_q <= starve_d;
      next_q <= next_d;
      parent_next_q <= parent_next_d;
      up_resv_q <= up_resv_d;
      dj_resv_q <= dj_resv_d;
      ev_valid_q <= grant;
      if (grant) begin
        ev_q <= ev_d;
        ev_up_q <= ev_up_d;
        ev_dj_q <= 1'b1;
        ev_open_q <= ev_open_d;
      end
    end
  end

  // the event stays on ev_o until the next grant, so the engine reads it in its first two stages
  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;
  assign ev_up_o = ev_up_q;
  assign ev_dj_o = ev_dj_q;
  assign ev_open_o = ev_open_q;

  logic unused_cmd_resp;
  assign unused_cmd_resp = ^{cmd_resp_i, cmd_fields, prev_msg, prev_cmd, prev_arrival};

  // checks
  `DDB_ASSERT(a_one_grant_per_two_cycles, ev_valid_o |=> !ev_valid_o)
  `DDB_ASSERT(a_no_grant_before_init, ev_valid_o |-> $past(init_done_i))
  `DDB_ASSERT(a_one_pop, $onehot0({arr_pop_o, rx_pop_o, check_pop_o, sweep_pop_o, cmd_pop_o}))
  `DDB_ASSERT(a_pop_arrival_valid, arr_pop_o |-> arr_valid_i)
  `DDB_ASSERT(a_pop_rx_valid, (rx_pop_o & ~rx_valid_i) == '0)
  `DDB_ASSERT(a_no_pop_while_claimed, (rx_pop_o & claimed) == '0)
  `DDB_ASSERT(a_link_holds_claim, (rx_valid_i & undecided) == '0)
  `DDB_ASSERT(a_early_only_msg, (ev_valid_o && ev_o.early) |-> (ev_o.kind == EV_MSG))
  `DDB_ASSERT(a_pop_check_valid, check_pop_o |-> check_valid_i)
  `DDB_ASSERT(a_pop_sweep_valid, sweep_pop_o |-> sweep_valid_i)
  `DDB_ASSERT(a_pop_cmd_valid, cmd_pop_o |-> cmd_valid_i)
  `DDB_ASSERT(a_arrival_kind, arr_valid_i |-> (arr_event_i.kind == EV_ARRIVE))
  `DDB_ASSERT(a_cmd_kind, cmd_valid_i |-> (cmd_event_i.kind == EV_CMD))
  `DDB_ASSERT(a_up_resv_not_negative, 32'(retire_up_i) + 32'(fold_retire_up_i) <= 32'(up_resv_q))
  `DDB_ASSERT(a_dj_resv_not_negative, 32'(retire_dj_i) + 32'(fold_retire_dj_i) <= 32'(dj_resv_q))
  `DDB_ASSERT(a_item_resv_bounded, 32'(item_resv) <= FOLD_LAG / 2)
  `DDB_ASSERT(a_done_resv_bounded, 32'(done_resv) <= FOLD_LAG / 2)
  `DDB_ASSERT(a_cmd_resp_tracked, cmd_resp_valid_i |-> cmd_track_q[FOLD_LAG-1].valid)
  `DDB_ASSERT(a_cmd_tracked_resp, cmd_track_q[FOLD_LAG-1].valid |-> cmd_resp_valid_i)
  `DDB_ASSERT(a_done_only_fold, done_need |-> (|(other_pick & source_fold)))
  `DDB_ASSERT(a_fold_no_grant_held, grant_other |-> !(|(other_pick & source_held[NUM_SOURCES-1:0])))
  `DDB_ASSERT(a_arrival_not_behind_write, arr_pop_o |-> !(FP32_EN && arr_behind_write))
  `DDB_ASSERT(a_fold_write_off_slot, fold_write_q |-> !slot_q)
  // the prediction never lets a completing source go without its entry
  `DDB_ASSERT(a_completion_reserved,
              (fold_job_valid_i && fold_job_complete_i) |-> done_resv_q[FOLD_LAG-1])
  `DDB_ASSERT(a_completion_has_entry,
              (fold_job_valid_i && fold_job_complete_i) |-> !(&fold_done_busy_i))
  `DDB_ASSERT(a_up_resv_bounded, up_resv_q <= SLOT_W'(REPLAY_DEPTH))
  `DDB_ASSERT(a_dj_resv_bounded, dj_resv_q <= DJ_FREE_W'(DJ_DEPTH))
  `DDB_ASSERT(a_grant_has_dj_room, grant |-> (dj_free_i > dj_resv_q))
  `DDB_ASSERT(a_held_event_stable, (ev_valid_o && !grant) |=> $stable(ev_o))
  `DDB_ASSERT_KNOWN(a_known_grant, ev_valid_o)
  `DDB_COVER(c_parent_burst_cut,
             slot && (burst_q == BURST_W'(PARENT_BURST)) && (|parent_ready) && grant_other)
  `DDB_COVER(c_forced_check, grant_check && (|other_ready))
  `DDB_COVER(c_early_grant, |(rx_pop_o & rx_early_i))
  `DDB_COVER(c_fold_hold, slot && (|(other_request & source_held[NUM_SOURCES-1:0])))
  `DDB_COVER(c_fold_item_room, slot && arr_valid_i && !item_room)
  `DDB_COVER(c_fold_done_room, slot && arr_valid_i && !done_room)
  `DDB_COVER(c_integer_without_room,
             grant_other && other_pick[SRC_ARRIVE] && !item_room && !arr_fold)
  `DDB_COVER(c_arrival_behind_write, slot && arr_valid_i && arr_behind_write)
  `DDB_COVER(
      c_behind_released,
      slot && granted_q[1] && prev_counts && prev_fold && prev_open && (|(other_request & after_prev[NUM_SOURCES-1:0])))
  `DDB_COVER(c_completion_not_reserved, grant_other && (|(other_pick & source_fold & source_open)))
  `DDB_COVER(c_child_abort_behind,
             slot && rx_offered[0] && (rx_msg_i[0].ftype == FLIT_ABORT) && source_held[SRC_CHILD])
  `DDB_COVER(
      c_integer_arrive_behind,
      slot && rx_offered[0] && (rx_msg_i[0].ftype == FLIT_ARRIVE) && !source_fold[SRC_CHILD] && source_held[SRC_CHILD])

endmodule
