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
    input  logic   cmd_valid_i,
    input  event_t cmd_event_i,
    output logic   cmd_pop_o,

    // room for engine outputs
    input logic [   SLOT_W-1:0] up_free_i,
    input logic [DJ_FREE_W-1:0] dj_free_i,
    input logic                 route_i,
    input logic [NUM_PORTS-1:0] link_active_i,
    input logic                 retire_up_i,
    input logic                 retire_dj_i,

    // engine
    output logic   ev_valid_o,
    output event_t ev_o,
    output logic   ev_up_o,
    output logic   ev_dj_o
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

  logic                     slot_q;
  logic   [    BURST_W-1:0] burst_q;
  logic   [    BURST_W-1:0] burst_d;
  logic   [   STARVE_W-1:0] starve_q;
  logic   [   STARVE_W-1:0] starve_d;
  logic   [   SOURCE_W-1:0] next_q;
  logic   [   SOURCE_W-1:0] next_d;
  logic                     parent_next_q;
  logic                     parent_next_d;
  logic   [     SLOT_W-1:0] up_resv_q;
  logic   [     SLOT_W-1:0] up_resv_d;
  logic   [  DJ_FREE_W-1:0] dj_resv_q;
  logic   [  DJ_FREE_W-1:0] dj_resv_d;
  logic                     ev_valid_q;
  event_t                   ev_q;
  event_t                   ev_d;
  logic                     ev_up_q;
  logic                     ev_up_d;
  logic                     ev_dj_q;

  logic                     route_active;
  logic                     up_room;
  logic                     dj_room;
  logic                     full_room;
  logic                     slot;
  logic                     force_check;

  logic   [NUM_SOURCES-1:0] other_request;
  logic   [NUM_SOURCES-1:0] other_ready;
  logic   [NUM_SOURCES-1:0] other_above;
  logic   [NUM_SOURCES-1:0] other_candidates;
  logic   [NUM_SOURCES-1:0] other_pick;
  logic   [NUM_PARENTS-1:0] parent_ready;
  logic   [NUM_PARENTS-1:0] parent_pick;
  logic                     check_ready;

  logic                     grant_check;
  logic                     grant_parent;
  logic                     grant_other;
  logic                     grant;

  function automatic event_t msg_event(logic [PORT_W-1:0] port, msg_t msg);
    event_t event_out;
    event_out = '0;
    event_out.kind = EV_MSG;
    event_out.group = msg.group[GROUP_W-1:0];
    event_out.port = port;
    event_out.msg = msg;
    return event_out;
  endfunction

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
      other_request[SRC_CHILD+child] = rx_valid_i[child];
    end
    other_request[SRC_SWEEP] = sweep_valid_i;
    other_request[SRC_CMD]   = cmd_valid_i;
  end

  assign other_ready = full_room ? other_request : '0;
  assign parent_ready[0] = rx_valid_i[PORT_PARENT] && dj_room;
  assign parent_ready[1] = BACKUP_EN && rx_valid_i[PORT_BACKUP] && dj_room;
  assign check_ready = check_valid_i && full_room;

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

  always_comb begin
    rx_pop_o = '0;
    for (int child = 0; child < NUM_CHILDREN; child++) begin
      rx_pop_o[child] = grant_other && other_pick[SRC_CHILD+child];
    end
    rx_pop_o[PORT_PARENT] = grant_parent && parent_pick[0];
    rx_pop_o[PORT_BACKUP] = grant_parent && parent_pick[1];
  end

  // granted event
  always_comb begin
    ev_d = '0;
    if (grant_check) begin
      ev_d.kind  = EV_CHECK;
      ev_d.group = check_group_i;
    end else if (grant_parent) begin
      ev_d = parent_pick[1] ? msg_event(PORT_W'(PORT_BACKUP), rx_msg_i[PORT_BACKUP]) :
          msg_event(PORT_W'(PORT_PARENT), rx_msg_i[PORT_PARENT]);
    end else if (other_pick[SRC_ARRIVE]) begin
      ev_d = arr_event_i;
    end else if (other_pick[SRC_SWEEP]) begin
      ev_d.kind  = EV_SWEEP;
      ev_d.group = sweep_group_i;
    end else if (other_pick[SRC_CMD]) begin
      ev_d = cmd_event_i;
    end else begin
      for (int child = 0; child < NUM_CHILDREN; child++) begin
        if (other_pick[SRC_CHILD+child]) begin
          ev_d = msg_event(PORT_W'(child), rx_msg_i[child]);
        end
      end
    end
  end

  assign ev_up_d = !grant_parent && route_active;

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
    if (retire_up_i) begin
      up_resv_d = up_resv_d - SLOT_W'(1);
    end

    dj_resv_d = dj_resv_q;
    if (grant) begin
      dj_resv_d = dj_resv_d + DJ_FREE_W'(1);
    end
    if (retire_dj_i) begin
      dj_resv_d = dj_resv_d - DJ_FREE_W'(1);
    end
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
    end else begin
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
      end
    end
  end

  // the event stays on ev_o until the next grant, so the engine reads it in its first two stages
  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;
  assign ev_up_o = ev_up_q;
  assign ev_dj_o = ev_dj_q;

  // checks
  `DDB_ASSERT(a_one_grant_per_two_cycles, ev_valid_o |=> !ev_valid_o)
  `DDB_ASSERT(a_no_grant_before_init, ev_valid_o |-> $past(init_done_i))
  `DDB_ASSERT(a_one_pop, $onehot0({arr_pop_o, rx_pop_o, check_pop_o, sweep_pop_o, cmd_pop_o}))
  `DDB_ASSERT(a_pop_arrival_valid, arr_pop_o |-> arr_valid_i)
  `DDB_ASSERT(a_pop_rx_valid, (rx_pop_o & ~rx_valid_i) == '0)
  `DDB_ASSERT(a_pop_check_valid, check_pop_o |-> check_valid_i)
  `DDB_ASSERT(a_pop_sweep_valid, sweep_pop_o |-> sweep_valid_i)
  `DDB_ASSERT(a_pop_cmd_valid, cmd_pop_o |-> cmd_valid_i)
  `DDB_ASSERT(a_arrival_kind, arr_valid_i |-> (arr_event_i.kind == EV_ARRIVE))
  `DDB_ASSERT(a_cmd_kind, cmd_valid_i |-> (cmd_event_i.kind == EV_CMD))
  `DDB_ASSERT(a_up_resv_not_negative, retire_up_i |-> (up_resv_q != '0))
  `DDB_ASSERT(a_dj_resv_not_negative, retire_dj_i |-> (dj_resv_q != '0))
  `DDB_ASSERT(a_up_resv_bounded, up_resv_q <= SLOT_W'(REPLAY_DEPTH))
  `DDB_ASSERT(a_dj_resv_bounded, dj_resv_q <= DJ_FREE_W'(DJ_DEPTH))
  `DDB_ASSERT(a_grant_has_dj_room, grant |-> (dj_free_i > dj_resv_q))
  `DDB_ASSERT(a_held_event_stable, (ev_valid_o && !grant) |=> $stable(ev_o))
  `DDB_ASSERT_KNOWN(a_known_grant, ev_valid_o)
  `DDB_COVER(c_parent_burst_cut,
             slot && (burst_q == BURST_W'(PARENT_BURST)) && (|parent_ready) && grant_other)
  `DDB_COVER(c_forced_check, grant_check && (|other_ready))

endmodule
