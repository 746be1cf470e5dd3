module tb_failover;
  import ddb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned S1_DELAY = 2;

  logic clk;
  logic rst_n;
  longint unsigned edge_count;

  // software and links
  logic route_write;
  logic route_value;
  logic [NUM_PORTS-1:0] link_down;
  logic [NUM_PORTS-1:0] link_up;
  logic [NUM_PORTS-1:0] link_active;
  logic init_done;

  // failover unit
  logic route;
  logic failover;
  logic route_lost;

  // timeout unit
  logic [TICK_W-1:0] tick;
  logic check_valid;
  logic [GROUP_W-1:0] check_group;
  logic sweep_valid;
  logic [GROUP_W-1:0] sweep_group;
  logic sweep_pop;
  logic sweep_pop_enable;
  logic [NUM_PORTS-1:0] port_fault;
  logic sweep_busy;

  // map of a non-root group with no children
  logic parent_valid;
  logic [PORT_W-1:0] parent_port;
  logic parent_live;
  logic [NUM_CHILDREN-1:0] children;
  logic map_fault;

  // a port is held down while its fault sweep runs
  assign link_active = link_up & ~port_fault;
  assign sweep_pop   = sweep_valid && sweep_pop_enable;

  ddb_failover u_failover (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .route_write_i(route_write),
      .route_value_i(route_value),
      .link_down_i  (link_down),
      .link_active_i(link_active),
      .port_fault_i (port_fault),
      .route_o      (route),
      .failover_o   (failover),
      .route_lost_o (route_lost)
  );

  ddb_timeout u_timeout (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .prescale_i   ('0),
      .tick_o       (tick),
      .check_valid_o(check_valid),
      .check_group_o(check_group),
      .check_pop_i  (1'b0),
      .link_down_i  (link_down),
      .sweep_valid_o(sweep_valid),
      .sweep_group_o(sweep_group),
      .sweep_pop_i  (sweep_pop),
      .port_fault_o (port_fault),
      .sweep_busy_o (sweep_busy)
  );

  ddb_port_map u_map (
      .child_mask_i  ('0),
      .root_i        (1'b0),
      .route_i       (route),
      .link_active_i (link_active),
      .port_fault_i  (port_fault),
      .parent_valid_o(parent_valid),
      .parent_port_o (parent_port),
      .parent_live_o (parent_live),
      .children_o    (children),
      .fault_o       (map_fault)
  );

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial edge_count = 0;
  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: tb_failover hung at cycle %0d", edge_count);
    end
  end

  function automatic void fail(string message);
    $fatal(1, "cycle %0d: %s", edge_count, message);
  endfunction

  // reference model
  // Written from the rules: a loss of the port that carries the route is decided when that
  // port's fault sweep has ended; a write takes the route as written and drops the decision.
  logic m_route;
  bit m_waiting;
  int m_lost_port;
  int unsigned failovers_seen;
  int unsigned losses_seen;
  int unsigned writes_cancelling;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_route = 1'b0;
      m_waiting = 1'b0;
      m_lost_port = PORT_PARENT;
    end else begin
      bit expect_failover;
      bit expect_lost;
      int route_port;
      expect_failover = 1'b0;
      expect_lost = 1'b0;
      route_port = m_route ? PORT_BACKUP : PORT_PARENT;
      if (route_write) begin
        if (m_waiting) writes_cancelling++;
        m_route   = route_value;
        m_waiting = 1'b0;
      end else if (link_down[route_port]) begin
        m_waiting   = 1'b1;
        m_lost_port = route_port;
      end else if (m_waiting && !port_fault[m_lost_port]) begin
        m_waiting = 1'b0;
        if (m_lost_port == PORT_PARENT && link_active[PORT_BACKUP]) begin
          m_route = 1'b1;
          expect_failover = 1'b1;
        end else begin
          expect_lost = 1'b1;
        end
      end
      #1;
      if (route !== m_route) fail($sformatf("route_o %b, expected %b", route, m_route));
      if (failover !== expect_failover) begin
        fail($sformatf("failover_o %b, expected %b", failover, expect_failover));
      end
      if (route_lost !== expect_lost) begin
        fail($sformatf("route_lost_o %b, expected %b", route_lost, expect_lost));
      end
      if (failover) failovers_seen++;
      if (route_lost) losses_seen++;
    end
  end

  // every group of a sweep that covers the loss of the route port sees the fault in its S1
  logic [S1_DELAY-1:0] pop_history;
  int sweep_loss_port;
  int route_port;

  assign route_port = route ? PORT_BACKUP : PORT_PARENT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_history <= '0;
      sweep_loss_port <= -1;
    end else begin
      pop_history <= {pop_history[S1_DELAY-2:0], sweep_pop};
      if (route_write) begin
        sweep_loss_port <= -1;
      end else if (link_down[route_port]) begin
        sweep_loss_port <= route_port;
      end else if (sweep_loss_port >= 0 && !port_fault[sweep_loss_port] && !sweep_busy) begin
        sweep_loss_port <= -1;
      end
      if (pop_history[S1_DELAY-1] && sweep_loss_port >= 0 && port_fault[sweep_loss_port] &&
          !map_fault) begin
        fail($sformatf("sweep group seen without the fault of port %0d", sweep_loss_port));
      end
    end
  end

  // stimulus, applied away from the clock edge
  task automatic idle_cycles(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_down(input int port);
    @(negedge clk);
    link_down[port] = 1'b1;
    link_up[port]   = 1'b0;
    @(negedge clk);
    link_down = '0;
  endtask

  task automatic write_route(input logic value);
    @(negedge clk);
    route_write = 1'b1;
    route_value = value;
    @(negedge clk);
    route_write = 1'b0;
    route_value = 1'($urandom);
  endtask

  task automatic run_sweep(input int unsigned max_stall = 3);
    do begin
      sweep_pop_enable = ($urandom_range(0, max_stall) == 0);
      @(negedge clk);
    end while (sweep_busy);
    sweep_pop_enable = 1'b0;
    idle_cycles(2);
  endtask

  // route stays put until the fault of the lost port clears, then moves on the next edge
  task automatic expect_decision(input int port, input bit switch_expected);
    bit old_route;
    old_route = route;
    sweep_pop_enable = 1'b1;
    while (port_fault[port]) begin
      if (route !== old_route) fail("route moved while the fault sweep ran");
      if (failover || route_lost) fail("decision reported while the fault sweep ran");
      sweep_pop_enable = 1'($urandom);
      @(negedge clk);
    end
    sweep_pop_enable = 1'b0;
    if (route !== old_route) fail("route moved in the cycle the fault cleared");
    @(negedge clk);
    if (switch_expected) begin
      if (route !== 1'b1 || failover !== 1'b1) fail("no failover after the sweep");
    end else begin
      if (route !== old_route || route_lost !== 1'b1) fail("route lost not reported");
    end
    @(negedge clk);
    if (failover || route_lost) fail("report longer than one cycle");
  endtask

  // tests
  task automatic test_reset_state();
    if (route !== 1'b0 || failover !== 1'b0 || route_lost !== 1'b0) fail("reset values");
    write_route(1'b1);
    if (route !== 1'b1) fail("route write 1 not taken");
    write_route(1'b1);
    write_route(1'b0);
    if (route !== 1'b0) fail("route write 0 not taken");
    $display("reset_state done");
  endtask

  task automatic test_failover();
    link_up[PORT_BACKUP] = 1'b1;
    pulse_down(PORT_PARENT);
    if (!port_fault[PORT_PARENT]) fail("no fault after the primary went down");
    expect_decision(PORT_PARENT, 1'b1);
    if (route !== 1'b1) fail("route not on the backup");

    // the primary retrains and goes down again while it is not the route
    link_up[PORT_PARENT] = 1'b1;
    idle_cycles(10);
    pulse_down(PORT_PARENT);
    run_sweep();
    if (route !== 1'b1) fail("a loss of the unrouted primary moved the route");
    $display("failover done");
  endtask

  task automatic test_backup_lost();
    // the backup is the route here
    pulse_down(PORT_BACKUP);
    expect_decision(PORT_BACKUP, 1'b0);
    if (route !== 1'b1) fail("route left the lost backup without a write");

    // software moves the route back to a retrained primary
    link_up[PORT_PARENT] = 1'b1;
    write_route(1'b0);
    if (route !== 1'b0) fail("route write after the loss not taken");
    $display("backup_lost done");
  endtask

  task automatic test_no_backup();
    link_up[PORT_BACKUP] = 1'b0;
    pulse_down(PORT_PARENT);
    expect_decision(PORT_PARENT, 1'b0);
    if (route !== 1'b0) fail("route moved to an inactive backup");

    // backup goes down during the sweep
    link_up[PORT_PARENT] = 1'b1;
    link_up[PORT_BACKUP] = 1'b1;
    idle_cycles(4);
    pulse_down(PORT_PARENT);
    repeat (NUM_GROUPS / 2) begin
      sweep_pop_enable = 1'b1;
      @(negedge clk);
    end
    pulse_down(PORT_BACKUP);
    expect_decision(PORT_PARENT, 1'b0);
    run_sweep();
    if (route !== 1'b0) fail("route moved to a backup lost during the sweep");
    $display("no_backup done");
  endtask

  task automatic test_unrouted_and_children();
    link_up = '1;
    for (int port = 0; port < NUM_CHILDREN; port++) begin
      pulse_down(port);
      link_up[port] = 1'b1;
    end
    pulse_down(PORT_BACKUP);
    link_up[PORT_BACKUP] = 1'b1;
    run_sweep();
    if (route !== 1'b0 || failovers_seen + losses_seen != 4) fail("a port off the route decided");
    $display("unrouted_and_children done");
  endtask

  task automatic test_extended_sweep();
    int unsigned reports_before;
    link_up = '1;
    reports_before = failovers_seen;
    pulse_down(PORT_PARENT);
    repeat (NUM_GROUPS - 2) begin
      sweep_pop_enable = 1'b1;
      @(negedge clk);
    end

    // a child loss restarts the count; the decision waits for the longer sweep
    pulse_down(1);
    repeat (NUM_GROUPS / 2) begin
      sweep_pop_enable = 1'b1;
      @(negedge clk);
      if (route !== 1'b0) fail("route moved before the extended sweep ended");
    end
    expect_decision(PORT_PARENT, 1'b1);
    if (failovers_seen != reports_before + 1) fail("one failover expected");
    write_route(1'b0);
    $display("extended_sweep done");
  endtask

  task automatic test_write_races();
    int unsigned reports_before;
    link_up = '1;
    reports_before = failovers_seen + losses_seen;

    // a write during the sweep drops the decision
    pulse_down(PORT_PARENT);
    idle_cycles(3);
    write_route(1'b0);
    run_sweep();
    if (route !== 1'b0) fail("dropped decision still moved the route");

    // a write in the cycle of the loss wins
    link_up = '1;
    @(negedge clk);
    link_down[PORT_PARENT] = 1'b1;
    link_up[PORT_PARENT] = 1'b0;
    route_write = 1'b1;
    route_value = 1'b1;
    @(negedge clk);
    link_down   = '0;
    route_write = 1'b0;
    run_sweep();
    if (route !== 1'b1) fail("write in the cycle of the loss lost");

    // a write in the cycle of the decision wins
    link_up = '1;
    pulse_down(PORT_BACKUP);
    sweep_pop_enable = 1'b1;
    while (port_fault[PORT_BACKUP]) @(negedge clk);
    sweep_pop_enable = 1'b0;
    route_write = 1'b1;
    route_value = 1'b0;
    @(negedge clk);
    route_write = 1'b0;
    if (route !== 1'b0 || route_lost) fail("write in the cycle of the decision lost");

    // the same for a decision that would fail over
    link_up = '1;
    pulse_down(PORT_PARENT);
    sweep_pop_enable = 1'b1;
    while (port_fault[PORT_PARENT]) @(negedge clk);
    sweep_pop_enable = 1'b0;
    route_write = 1'b1;
    route_value = 1'b0;
    @(negedge clk);
    route_write = 1'b0;
    if (route !== 1'b0 || failover) fail("write in the cycle of the failover lost");
    idle_cycles(3);
    if (failovers_seen + losses_seen != reports_before) fail("a cancelled decision was reported");
    $display("write_races done");
  endtask

  task automatic test_random();
    int unsigned failovers;
    int unsigned losses;
    failovers = failovers_seen;
    losses = losses_seen;
    link_up = '1;
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      @(negedge clk);
      link_down = '0;
      route_write = 1'b0;
      sweep_pop_enable = ($urandom_range(0, 3) != 0);
      if ($urandom_range(0, 799) == 0) begin
        int port;
        port = $urandom_range(PORT_PARENT, PORT_BACKUP);
        if ($urandom_range(0, 3) == 0) port = $urandom_range(0, NUM_CHILDREN - 1);
        if (link_active[port]) begin
          link_down[port] = 1'b1;
          link_up[port]   = 1'b0;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!link_up[port] && !port_fault[port] && $urandom_range(0, 199) == 0) begin
          link_up[port] = 1'b1;
        end
      end
      if ($urandom_range(0, 4999) == 0) begin
        route_write = 1'b1;
        route_value = 1'($urandom);
      end
    end
    @(negedge clk);
    link_down   = '0;
    route_write = 1'b0;
    run_sweep();
    $display("random: %0d failovers, %0d routes lost, %0d decisions dropped by writes",
             failovers_seen - failovers, losses_seen - losses, writes_cancelling);
    if (failovers_seen == failovers || losses_seen == losses) fail("random run missed a case");
  endtask

  task automatic test_reset_mid_sweep();
    link_up = '1;
    write_route(1'b0);
    pulse_down(PORT_PARENT);
    idle_cycles(5);
    rst_n = 1'b0;
    idle_cycles(1);
    if (route !== 1'b0 || failover || route_lost) fail("reset did not clear the unit");
    rst_n = 1'b1;
    run_sweep();
    if (route !== 1'b0) fail("a decision survived the reset");

    // first cycle after the reset
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    route_write = 1'b1;
    route_value = 1'b1;
    @(negedge clk);
    route_write = 1'b0;
    if (route !== 1'b1) fail("write in the first cycle after reset not taken");
    write_route(1'b0);
    $display("reset_mid_sweep done");
  endtask

  initial begin
    rst_n = 1'b0;
    route_write = 1'b0;
    route_value = 1'b0;
    link_down = '0;
    link_up = '1;
    init_done = 1'b0;
    sweep_pop_enable = 1'b0;
    failovers_seen = 0;
    losses_seen = 0;
    writes_cancelling = 0;
    idle_cycles(3);
    rst_n = 1'b1;
    idle_cycles(2);
    init_done = 1'b1;

    test_reset_state();
    test_failover();
    test_backup_lost();
    test_no_backup();
    test_unrouted_and_children();
    test_extended_sweep();
    test_write_races();
    test_random();
    test_reset_mid_sweep();
    $display("PASS tb_failover");
    $finish;
  end

endmodule
