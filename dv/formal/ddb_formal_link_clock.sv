module ddb_formal_link_clock #(
    // width of ddb_pkg::PHY_W, because read_verilog does not read the package
    parameter int unsigned PHY_W = 32
) (
    input logic                  send_valid_i,
    input logic [1:0]            rx_pop_i,
    input logic [1:0]            null_hold_i,
    input logic [1:0]            phy_ready_i,
    input logic [1:0]            drop_i,
    input logic [1:0][PHY_W-1:0] flip_i,
    input logic [1:0]            format_i
);

  // Multiclock mode makes the clock an input that can hold still or toggle in any step. The clock
  // toggles in every step here instead, so that every rising edge takes exactly two steps and the
  // search skips the idle steps. Yosys reads this file with read_verilog, for $global_clock.
  logic clk = 1'b0;

  always @($global_clock) begin
    clk <= !clk;
  end

  ddb_formal_link u_harness (
      .clk_i       (clk),
      .send_valid_i(send_valid_i),
      .rx_pop_i    (rx_pop_i),
      .null_hold_i (null_hold_i),
      .phy_ready_i (phy_ready_i),
      .drop_i      (drop_i),
      .flip_i      (flip_i),
      .format_i    (format_i)
  );

endmodule
