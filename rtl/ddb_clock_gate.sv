module ddb_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef DDB_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic icg_enable_q;

  // latch open while the clock is low, so the enable cannot glitch the gated clock
  always_latch begin
    if (!clk_i) begin
      icg_enable_q = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && icg_enable_q;

`ifndef SYNTHESIS
  // A flop on clk_i takes the enable as it stands at the rising edge, after the latch has closed.
  // The two disagree only when a driver without delay changes the enable in the time step of the
  // edge, and the gated flops would then miss a write that the rest of the logic saw.
  always @(posedge clk_i) begin
    gate_enable_before_edge :
    assert ((en_i || test_en_i) == icg_enable_q)
    else $error("%m: enable changed in the time step of the rising edge");
  end
`endif
`endif

endmodule
