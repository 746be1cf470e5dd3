module ddb_fp32_add_cover
  import ddb_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            in_valid_i,
    input logic [FP_W-1:0] a_i,
    input logic [FP_W-1:0] b_i
);

  `include "ddb_assert.svh"

  localparam logic [FP_W-2:0] MAGNITUDE_INF = 31'h7f80_0000;

  logic opposite_signs;
  logic both_inf;
  logic both_zero;

  assign opposite_signs = a_i[FP_W-1] != b_i[FP_W-1];
  assign both_inf = (a_i[FP_W-2:0] == MAGNITUDE_INF) && (b_i[FP_W-2:0] == MAGNITUDE_INF);
  assign both_zero = (a_i[FP_W-2:0] == '0) && (b_i[FP_W-2:0] == '0);

  `DDB_COVER(c_inf_minus_inf, in_valid_i && opposite_signs && both_inf)
  `DDB_COVER(c_zero_minus_zero, in_valid_i && opposite_signs && both_zero)

endmodule
