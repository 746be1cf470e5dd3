// Clock gate of the engine proofs, read in place of rtl/ddb_clock_gate.sv. The proofs run on one
// clock, so the gated flops load in every cycle here. The only gated flops in the proofs are the
// scheduler's fold rows, which stay zero because no group has a fold operator, and the harness
// asserts that they do, so a row loads the value it holds.
module ddb_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  assign clk_o = clk_i;

  logic unused_enable;
  assign unused_enable = ^{en_i, test_en_i};

endmodule
