module tb_hub1;
  import ddb_pkg::*;
  import ddb_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // links stay down unless a test loops a port back
  logic [NUM_PORTS-1:0][31:0] tx_data;
  logic [NUM_PORTS-1:0]       tx_valid;
  logic [NUM_PORTS-1:0]       tx_ready;
  logic [NUM_PORTS-1:0][31:0] rx_data;
  logic [NUM_PORTS-1:0]       rx_valid;
  logic [NUM_PORTS-1:0]       link_up;
  logic [NUM_PORTS-1:0]       loopback;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      tx_ready[p] = 1'b1;
      rx_data[p] = loopback[p] ? tx_data[p] : '0;
      rx_valid[p] = loopback[p] & tx_valid[p];
      link_up[p] = loopback[p];
    end
  end

  ddb_tb_hub u_hub0 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .phy_tx_data_o (tx_data),
    .phy_tx_valid_o(tx_valid),
    .phy_tx_ready_i(tx_ready),
    .phy_rx_data_i (rx_data),
    .phy_rx_valid_i(rx_valid),
    .phy_link_up_i (link_up)
  );

  ddb_env env;
  string  test_name;
  int     seed;

  `include "tb_hub1_tests.svh"
  `include "tb_hub1_storage_tests.svh"
  `include "tb_hub1_fp32_audit_tests.svh"
  `include "tb_hub1_race_tests.svh"
  `include "tb_hub1_row_tests.svh"
  `include "ddb_half_steps.svh"
  `include "tb_hub1_half_tests.svh"

  initial begin
    loopback = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_and_init";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    #1 rst_n = 1'b0;
    env = new(1, test_name);
    env.attach(0, u_hub0.axi, u_hub0.lite);
    env.start();
    run_test(test_name);
    env.finish();
  end

  final if (env != null && env.passed) $display("PASS %s", test_name);

endmodule
