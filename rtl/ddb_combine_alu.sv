`include "ddb_assert.svh"

module ddb_combine_alu
  import ddb_pkg::*;
(
    input  op_e               op_i,
    input  logic [DATA_W-1:0] acc_i,
    input  logic [DATA_W-1:0] operand_i,
    output logic [DATA_W-1:0] result_o
);

  localparam int unsigned FP_EXP_W = 8;
  localparam int unsigned FP_FRAC_W = 23;
  localparam int unsigned F16_EXP_W = 5;
  localparam int unsigned F16_FRAC_W = 10;

  logic [DATA_W-1:0] sum;
  logic              less_u;
  logic              less_s;
  logic [DATA_W-1:0] min_s;
  logic [DATA_W-1:0] min_u;
  logic [DATA_W-1:0] max_s;
  logic [DATA_W-1:0] max_u;
  logic [DATA_W-1:0] fmax;
  logic [DATA_W-1:0] hmax;

  // integer candidates
  assign sum = acc_i + operand_i;
  assign less_u = acc_i < operand_i;
  assign less_s = (acc_i[DATA_W-1] != operand_i[DATA_W-1]) ? acc_i[DATA_W-1] : less_u;

  assign min_s = less_s ? acc_i : operand_i;
  assign min_u = less_u ? acc_i : operand_i;
  assign max_s = less_s ? operand_i : acc_i;
  assign max_u = less_u ? operand_i : acc_i;

  // fp32, bfloat16 and binary16 max
  if (FP32_EN) begin : g_fmax
    logic              narrow;
    logic              short_exp;
    logic [  FP_W-1:0] acc_fp;
    logic [  FP_W-1:0] operand_fp;
    logic              acc_nan;
    logic              operand_nan;
    logic [  FP_W-1:0] acc_key;
    logic [  FP_W-1:0] operand_key;
    logic [  FP_W-1:0] fp_max;
    logic [HALF_W-1:0] half_nan;

    assign narrow = (op_i == OP_BMAX) || (op_i == OP_HMAX);
    assign short_exp = op_i == OP_HMAX;

    // A narrow value placed in the upper half orders exactly as it does in its own format.
    assign acc_fp = narrow ? {acc_i[HALF_W-1:0], {(FP_W - HALF_W) {1'b0}}} : acc_i[FP_W-1:0];
    assign operand_fp = narrow ? {operand_i[HALF_W-1:0], {(FP_W - HALF_W) {1'b0}}} :
        operand_i[FP_W-1:0];

    assign acc_nan = short_exp ? (&acc_i[HALF_W-2-:F16_EXP_W]) && (|acc_i[F16_FRAC_W-1:0]) :
        (&acc_fp[FP_W-2-:FP_EXP_W]) && (|acc_fp[FP_FRAC_W-1:0]);
    assign operand_nan = short_exp ?
        (&operand_i[HALF_W-2-:F16_EXP_W]) && (|operand_i[F16_FRAC_W-1:0]) :
        (&operand_fp[FP_W-2-:FP_EXP_W]) && (|operand_fp[FP_FRAC_W-1:0]);

    // Map sign-magnitude onto an unsigned order so that one compare covers every
    // sign combination and puts -0 below +0.
    assign acc_key = acc_fp[FP_W-1] ? ~acc_fp : {1'b1, acc_fp[FP_W-2:0]};
    assign operand_key = operand_fp[FP_W-1] ? ~operand_fp : {1'b1, operand_fp[FP_W-2:0]};

    assign half_nan = short_exp ? F16_QNAN : BF16_QNAN;

    always_comb begin
      if (acc_nan || operand_nan) begin
        fp_max = narrow ? {half_nan, {(FP_W - HALF_W) {1'b0}}} : FP_QNAN;
      end else if (acc_key < operand_key) begin
        fp_max = operand_fp;
      end else begin
        fp_max = acc_fp;
      end
    end

    assign fmax = {{(DATA_W - FP_W) {1'b0}}, fp_max};
    assign hmax = {{(DATA_W - HALF_W) {1'b0}}, fp_max[FP_W-1-:HALF_W]};
  end else begin : g_no_fmax
    assign fmax = '0;
    assign hmax = '0;
  end

  // operator select
  always_comb begin
    unique case (op_i)
      OP_ADD: result_o = sum;
      OP_MIN_S: result_o = min_s;
      OP_MIN_U: result_o = min_u;
      OP_MAX_S: result_o = max_s;
      OP_MAX_U: result_o = max_u;
      OP_AND: result_o = acc_i & operand_i;
      OP_OR: result_o = acc_i | operand_i;
      OP_XOR: result_o = acc_i ^ operand_i;
      OP_FMAX: result_o = fmax;
      OP_BMAX, OP_HMAX: result_o = hmax;
      default: result_o = '0;
    endcase
  end

  // The unit has no clock, so its checks are deferred immediate assertions
  // rather than the clocked macros.
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(op_i) && (op_i == OP_FMAX)) begin
      a_fmax_upper_zero :
      assert final (result_o[DATA_W-1:FP_W] == '0)
      else $error("%m: fmax result has upper bits set");
    end
    if (!$isunknown(op_i) && (op_i inside {OP_BMAX, OP_HMAX})) begin
      a_hmax_upper_zero :
      assert final (result_o[DATA_W-1:HALF_W] == '0)
      else $error("%m: bmax or hmax result has upper bits set");
    end
  end
`endif

endmodule
