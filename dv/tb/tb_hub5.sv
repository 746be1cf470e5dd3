// root hub 0 with children 1, 2 and 3 on its ports 0 to 2, and hub 4 below hub 1 (port 0), so the
// chain 0-1-4 passes a mid hub; hub 4's backup parent port 5 is wired to port 3 of the root
module tb_hub5;
  import ddb_pkg::*;
  import ddb_tb_pkg::*;

  localparam int NUM_HUBS = 5;
  localparam int NUM_LINKS = 5;
  localparam int LINK_PARENT[NUM_LINKS] = '{0, 0, 0, 1, 0};
  localparam int LINK_PARENT_PORT[NUM_LINKS] = '{0, 1, 2, 0, 3};
  localparam int LINK_CHILD[NUM_LINKS] = '{1, 2, 3, 4, 4};
  localparam int LINK_CHILD_PORT[NUM_LINKS] = '{4, 4, 4, 4, 5};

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
  `include "ddb_strike_steps.svh"
  `include "tb_hub5_link_tests.svh"
  `include "tb_hub5_tests.svh"
  `include "tb_tree_fadd_tests.svh"
  `include "tb_hub5_fp32_audit_tests.svh"
  `include "tb_hub5_proto_tests.svh"
  `include "tb_hub5_early_tests.svh"
  `include "tb_hub5_credit_tests.svh"
  `include "tb_hub5_race_tests.svh"
  `include "tb_hub5_spec_tests.svh"
  `include "ddb_half_steps.svh"
  `include "tb_tree_half_tests.svh"
  `include "tb_hub5_half_tests.svh"

  initial begin
    u_tree.links_default();
    clear_tree_state();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "tree_all_ops";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    #1 rst_n = 1'b0;
    wait (hub_ports.size() == NUM_HUBS);
    env = new(NUM_HUBS, test_name);
    env.lag_window = 400;
    env.watchdog_limit = 400000;
    foreach (hub_ports[i]) env.attach(hub_ports[i].hub, hub_ports[i].axi, hub_ports[i].lite);
    for (int l = 0; l < NUM_LINKS; l++)
      if (LINK_CHILD_PORT[l] == PORT_PARENT) env.model.connect(LINK_PARENT[l], LINK_PARENT_PORT[l], LINK_CHILD[l]);
    env.start();
    run_test(test_name);
    env.finish();
  end

  final if (env != null && env.passed) $display("PASS %s", test_name);

endmodule
