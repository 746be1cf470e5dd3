`include "ddb_assert.svh"

module ddb_timeout
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    // tick
    input  logic [PRESCALE_W-1:0] prescale_i,
    output logic [    TICK_W-1:0] tick_o,

    // deadline scan
    output logic               check_valid_o,
    output logic [GROUP_W-1:0] check_group_o,
    input  logic               check_pop_i,

    // link-fault sweep
    input  logic [NUM_PORTS-1:0] link_down_i,
    output logic                 sweep_valid_o,
    output logic [  GROUP_W-1:0] sweep_group_o,
    input  logic                 sweep_pop_i,
    output logic [NUM_PORTS-1:0] port_fault_o,
    output logic                 sweep_busy_o
);

  localparam int unsigned RETIRE_CYCLES = 4;
  localparam int unsigned LEFT_W = $clog2(NUM_GROUPS + 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  logic [   PRESCALE_W-1:0]                cycle_count_q;
  logic [   PRESCALE_W-1:0]                cycle_count_d;
  logic [       TICK_W-1:0]                tick_q;
  logic                                    tick_step;

  logic [      GROUP_W-1:0]                check_group_q;
  logic [      GROUP_W-1:0]                check_group_d;

  logic [      GROUP_W-1:0]                sweep_group_q;
  logic [      GROUP_W-1:0]                sweep_group_d;
  logic [       LEFT_W-1:0]                sweep_left_q;
  logic [       LEFT_W-1:0]                sweep_left_d;
  logic                                    sweep_fire;
  logic                                    sweep_last;
  logic [    NUM_PORTS-1:0]                port_fault_q;
  logic [    NUM_PORTS-1:0]                port_fault_d;
  logic [RETIRE_CYCLES-1:0][NUM_PORTS-1:0] retire_q;
  logic [RETIRE_CYCLES-1:0][NUM_PORTS-1:0] retire_d;

  // prescaler
  always_comb begin
    cycle_count_d = cycle_count_q + 1'b1;
    tick_step = 1'b0;
    if (prescale_i == '0) begin
      cycle_count_d = '0;
    end else if (cycle_count_d >= prescale_i) begin
      cycle_count_d = '0;
      tick_step = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_count_q <= '0;
      tick_q <= '0;
    end else begin
      cycle_count_q <= cycle_count_d;
      if (tick_step) tick_q <= tick_q + 1'b1;
    end
  end

  assign tick_o = tick_q;

  // deadline scan
  assign check_valid_o = init_done_i;
  assign check_group_o = check_group_q;

  always_comb begin
    check_group_d = check_group_q;
    if (check_valid_o && check_pop_i) begin
      check_group_d = (check_group_q == LAST_GROUP) ? '0 : check_group_q + 1'b1;
    end
  end

  // link-fault sweep
  // A link_down pulse reloads the count of groups still to issue, so the sweep in progress
  // runs on around the table until every group has been issued after the newest pulse.
  assign sweep_fire = sweep_valid_o && sweep_pop_i;
  assign sweep_last = sweep_fire && sweep_left_q == LEFT_W'(1) && link_down_i == '0;

  always_comb begin
    sweep_group_d = sweep_group_q;
    sweep_left_d  = sweep_left_q;
    if (sweep_fire) begin
      sweep_group_d = (sweep_group_q == LAST_GROUP) ? '0 : sweep_group_q + 1'b1;
      sweep_left_d  = sweep_left_q - 1'b1;
    end
    if (link_down_i != '0) begin
      sweep_left_d = LEFT_W'(NUM_GROUPS);
      if (sweep_left_q == '0) sweep_group_d = '0;
    end
  end

  // fault retirement
  // Ports clear four cycles after the last sweep pop, when that event has left the engine.
  // A new pulse on a port drops it from the retiring ports.
  always_comb begin
    retire_d[0] = sweep_last ? port_fault_q : '0;
    for (int stage = 1; stage < RETIRE_CYCLES; stage++) begin
      retire_d[stage] = retire_q[stage-1];
    end
    for (int stage = 0; stage < RETIRE_CYCLES; stage++) begin
      retire_d[stage] = retire_d[stage] & ~link_down_i;
    end
    port_fault_d = (port_fault_q & ~retire_q[RETIRE_CYCLES-1]) | link_down_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_group_q <= '0;
      sweep_group_q <= '0;
      sweep_left_q  <= '0;
      port_fault_q  <= '0;
      retire_q      <= '0;
    end else begin
      check_group_q <= check_group_d;
      sweep_group_q <= sweep_group_d;
      sweep_left_q  <= sweep_left_d;
      port_fault_q  <= port_fault_d;
      retire_q      <= retire_d;
    end
  end

  assign sweep_valid_o = init_done_i && sweep_left_q != '0;
  assign sweep_group_o = sweep_group_q;
  assign sweep_busy_o  = sweep_left_q != '0 || retire_q != '0;
  assign port_fault_o  = port_fault_q;

  // handshakes
  `DDB_ASSERT(a_check_pop_valid, check_pop_i |-> check_valid_o)
  `DDB_ASSERT(a_sweep_pop_valid, sweep_pop_i |-> sweep_valid_o)
  `DDB_ASSERT(a_check_hold, check_valid_o && !check_pop_i |=> $stable(check_group_o))
  `DDB_ASSERT(a_sweep_hold, sweep_valid_o && !sweep_pop_i |=> sweep_valid_o)
  `DDB_ASSERT(a_sweep_group_hold, sweep_valid_o && !sweep_pop_i |=> $stable(sweep_group_o))
  `DDB_ASSERT_KNOWN(a_check_valid_known, check_valid_o)
  `DDB_ASSERT_KNOWN(a_sweep_valid_known, sweep_valid_o)

  // invariants
  `DDB_ASSERT(a_check_range, 32'(check_group_o) < NUM_GROUPS)
  `DDB_ASSERT(a_sweep_range, 32'(sweep_group_o) < NUM_GROUPS)
  `DDB_ASSERT(a_sweep_left_range, 32'(sweep_left_q) <= NUM_GROUPS)
  `DDB_ASSERT(a_fault_on_down, link_down_i != '0 |=> &(port_fault_o | ~$past(link_down_i)))
  `DDB_ASSERT(a_fault_needs_sweep, port_fault_o != '0 |-> sweep_busy_o)
  `DDB_ASSERT(a_init_first, !init_done_i |-> !check_valid_o && !sweep_valid_o)
  `DDB_ASSERT(a_init_sticky, !$fell(init_done_i))

endmodule
