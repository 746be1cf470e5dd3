// root hub 0, mid hubs 1 to 4 on its child ports, and leaves 5 to 20, four below each mid hub
module tb_hub21;
  import ddb_pkg::*;
  import ddb_tb_pkg::*;

  localparam int NUM_HUBS = 21;
  localparam int NUM_LINKS = 20;

  function automatic int link_parent(int l);
    return (l < 4) ? 0 : 1 + (l - 4) / 4;
  endfunction

  function automatic int link_parent_port(int l);
    return (l < 4) ? l : (l - 4) % 4;
  endfunction

  localparam int LINK_PARENT[NUM_LINKS] = '{
    link_parent(0), link_parent(1), link_parent(2), link_parent(3), link_parent(4), link_parent(5), link_parent(6),
    link_parent(7), link_parent(8), link_parent(9), link_parent(10), link_parent(11), link_parent(12),
    link_parent(13), link_parent(14), link_parent(15), link_parent(16), link_parent(17), link_parent(18),
    link_parent(19)
  };
  localparam int LINK_PARENT_PORT[NUM_LINKS] = '{
    link_parent_port(0), link_parent_port(1), link_parent_port(2), link_parent_port(3), link_parent_port(4),
    link_parent_port(5), link_parent_port(6), link_parent_port(7), link_parent_port(8), link_parent_port(9),
    link_parent_port(10), link_parent_port(11), link_parent_port(12), link_parent_port(13), link_parent_port(14),
    link_parent_port(15), link_parent_port(16), link_parent_port(17), link_parent_port(18), link_parent_port(19)
  };
  localparam int LINK_CHILD[NUM_LINKS] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20};
  localparam int LINK_CHILD_PORT[NUM_LINKS] = '{default: 4};
  localparam int FIRST_LEAF = 5;
  localparam int LATENCY_MAX = 120;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  ddb_tb_tree #(
    .NUM_HUBS        (NUM_HUBS),
    .NUM_LINKS       (NUM_LINKS),
    .LINK_PARENT     (LINK_PARENT),
    .LINK_PARENT_PORT(LINK_PARENT_PORT),
    .LINK_CHILD      (LINK_CHILD),
    .LINK_CHILD_PORT (LINK_CHILD_PORT)
  ) u_tree (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  ddb_env env;
  string  test_name;
  int     seed;

  `include "ddb_tree_steps.svh"
  `include "tb_hub21_link_tests.svh"
  `include "tb_hub21_tests.svh"
  `include "tb_hub21_worst_tests.svh"
  `include "tb_tree_fadd_tests.svh"
  `include "tb_hub21_proto_tests.svh"
  `include "ddb_half_steps.svh"
  `include "tb_tree_half_tests.svh"

  initial begin
    u_tree.links_default();
    clear_tree_state();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "latency";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    #1 rst_n = 1'b0;
    wait (hub_ports.size() == NUM_HUBS);
    env = new(NUM_HUBS, test_name);
    env.lag_window = 600;
    env.watchdog_limit = 2000000;
    foreach (hub_ports[i]) env.attach(hub_ports[i].hub, hub_ports[i].axi, hub_ports[i].lite);
    for (int l = 0; l < NUM_LINKS; l++) env.model.connect(LINK_PARENT[l], LINK_PARENT_PORT[l], LINK_CHILD[l]);
    env.start();
    run_test(test_name);
    env.finish();
  end

  final if (env != null && env.passed) $display("PASS %s", test_name);

endmodule
