`include "ddb_assert.svh"

module ddb_failover
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // software route
    input logic route_write_i,
    input logic route_value_i,

    // links and their fault sweep
    input logic [NUM_PORTS-1:0] link_down_i,
    input logic [NUM_PORTS-1:0] link_active_i,
    input logic [NUM_PORTS-1:0] port_fault_i,

    // route and fault reports
    output logic route_o,
    output logic failover_o,
    output logic route_lost_o
);

  localparam logic ROUTE_PRIMARY = 1'b0;
  localparam logic ROUTE_BACKUP = 1'b1;

  logic route_q;
  logic route_d;
  logic pending_q;
  logic pending_d;
  logic failover_q;
  logic route_lost_q;

  logic route_down;
  logic route_fault;
  logic sweep_done;
  logic switch_route;
  logic lose_route;

  // the port that carries the route
  assign route_down = (route_q == ROUTE_BACKUP) ? link_down_i[PORT_BACKUP] :
      link_down_i[PORT_PARENT];
  assign route_fault = (route_q == ROUTE_BACKUP) ? port_fault_i[PORT_BACKUP] :
      port_fault_i[PORT_PARENT];

  // decision once the sweep of the lost port is over
  // The route is kept until the port fault clears, because the sweep finds the groups to abort
  // through the current route and would abort none if the route had already moved.
  assign sweep_done = pending_q && !route_fault && !route_down;
  assign switch_route = sweep_done && (route_q == ROUTE_PRIMARY) && link_active_i[PORT_BACKUP];
  assign lose_route = sweep_done && !switch_route;

  always_comb begin
    route_d   = route_q;
    pending_d = pending_q;
    if (route_down) begin
      pending_d = 1'b1;
    end else if (sweep_done) begin
      pending_d = 1'b0;
    end
    if (switch_route) begin
      route_d = ROUTE_BACKUP;
    end

    // a software write sets the route as written and drops a decision still waiting
    if (route_write_i) begin
      route_d   = route_value_i;
      pending_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q      <= ROUTE_PRIMARY;
      pending_q    <= 1'b0;
      failover_q   <= 1'b0;
      route_lost_q <= 1'b0;
    end else begin
      route_q      <= route_d;
      pending_q    <= pending_d;
      failover_q   <= switch_route && !route_write_i;
      route_lost_q <= lose_route && !route_write_i;
    end
  end

  assign route_o = route_q;
  assign failover_o = failover_q;
  assign route_lost_o = route_lost_q;

  // child ports have their own sweep and never move the route
  logic unused_children;
  assign unused_children = ^{
      link_down_i[NUM_CHILDREN-1:0],
      link_active_i[PORT_PARENT:0],
      port_fault_i[NUM_CHILDREN-1:0]
  };

  // reports
  `DDB_ASSERT(a_one_report, !(failover_o && route_lost_o))
  `DDB_ASSERT(a_failover_moves_route, failover_o |-> route_o && !$past(route_o))
  `DDB_ASSERT(a_failover_to_active, failover_o |-> $past(link_active_i[PORT_BACKUP]))
  `DDB_ASSERT(a_report_after_sweep, (failover_o || route_lost_o) |-> $past(pending_q))
  `DDB_ASSERT(a_lost_keeps_route, route_lost_o |-> $stable(route_o))
  `DDB_ASSERT_KNOWN(a_known_outputs, {route_o, failover_o, route_lost_o})

  // invariants
  `DDB_ASSERT(a_route_moves_by_cause, $changed(route_o) |-> $past(route_write_i) || failover_o)
  `DDB_ASSERT(a_pending_under_fault, $rose(pending_q) |-> route_fault)
  `DDB_ASSERT(a_switch_after_sweep, switch_route |-> !port_fault_i[PORT_PARENT])

  `DDB_COVER(c_failover, failover_o)
  `DDB_COVER(c_backup_lost, route_lost_o && route_o == ROUTE_BACKUP)
  `DDB_COVER(c_primary_lost, route_lost_o && route_o == ROUTE_PRIMARY)
  `DDB_COVER(c_write_while_pending, route_write_i && pending_q)

endmodule
