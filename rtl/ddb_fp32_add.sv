`include "ddb_assert.svh"

module ddb_fp32_add
  import ddb_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                  clk_i,
    // the assertions sample the asynchronous reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  in_valid_i,
    input  fold_fmt_e             fmt_i,
    input  logic      [ FP_W-1:0] a_i,
    input  logic      [ FP_W-1:0] b_i,
    input  logic      [TAG_W-1:0] tag_i,
    output logic                  out_valid_o,
    output logic      [ FP_W-1:0] sum_o,
    output logic      [TAG_W-1:0] tag_o
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned MANT_W = FRAC_W + 1;
  // mantissa with guard, round and sticky bits
  localparam int unsigned EXT_W = MANT_W + 3;
  localparam int unsigned SUM_W = EXT_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned LZ_W = 5;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;
  // binary16 in the FP32 fields: exponent width and the fraction bits below its LSB
  localparam int unsigned F16_EXP_W = 5;
  localparam int unsigned F16_PAD_W = EXP_W - F16_EXP_W;
  localparam int unsigned F16_FRAC_W = 10;
  localparam int unsigned F16_LOW_W = FRAC_W - F16_FRAC_W;
  localparam int unsigned BF16_LOW_W = FP_W - HALF_W;
  // LSB of each narrow format in the normalized sum, above guard, round and sticky
  localparam int unsigned BF16_LSB = BF16_LOW_W + 3;
  localparam int unsigned F16_LSB = F16_LOW_W + 3;
  localparam logic [EXP_W-1:0] F16_EXP_ONES = EXP_W'(2 ** F16_EXP_W - 1);

  function automatic logic [LZ_W-1:0] leading_zeros(logic [EXT_W-1:0] value);
    leading_zeros = LZ_W'(EXT_W);
    for (int unsigned i = 0; i < EXT_W; i++) begin
      if (value[i]) begin
        leading_zeros = LZ_W'(EXT_W - 1 - i);
      end
    end
  endfunction

  // stage 1: unpack, classify, align, add

  logic            fmt_bf16;
  logic            fmt_f16;
  logic            fmt_f32;
  logic [FP_W-1:0] a_bf16;
  logic [FP_W-1:0] b_bf16;
  logic [FP_W-1:0] a_f16;
  logic [FP_W-1:0] b_f16;
  logic [FP_W-1:0] a_wide;
  logic [FP_W-1:0] b_wide;

  assign fmt_bf16 = fmt_i == FOLD_BF16;
  assign fmt_f16 = fmt_i == FOLD_F16;
  assign fmt_f32 = !(fmt_bf16 || fmt_f16);

  // Narrow operands are placed in the FP32 fields. binary16 keeps its own exponent bias, so the
  // floor of the normalization shift at exponent 1 is its smallest normal exponent as well.
  assign a_bf16 = {a_i[HALF_W-1:0], {BF16_LOW_W{1'b0}}};
  assign b_bf16 = {b_i[HALF_W-1:0], {BF16_LOW_W{1'b0}}};
  assign a_f16 = {a_i[HALF_W-1], {F16_PAD_W{1'b0}}, a_i[HALF_W-2:0], {F16_LOW_W{1'b0}}};
  assign b_f16 = {b_i[HALF_W-1], {F16_PAD_W{1'b0}}, b_i[HALF_W-2:0], {F16_LOW_W{1'b0}}};

  assign a_wide = ({FP_W{fmt_f32}} & a_i) | ({FP_W{fmt_bf16}} & a_bf16) | ({FP_W{fmt_f16}} & a_f16);
  assign b_wide = ({FP_W{fmt_f32}} & b_i) | ({FP_W{fmt_bf16}} & b_bf16) | ({FP_W{fmt_f16}} & b_f16);

  logic              a_sign;
  logic              b_sign;
  logic [ EXP_W-1:0] a_exp;
  logic [ EXP_W-1:0] b_exp;
  logic [MANT_W-1:0] a_mant;
  logic [MANT_W-1:0] b_mant;
  logic              a_nan;
  logic              b_nan;
  logic              a_inf;
  logic              b_inf;
  logic              a_exp_max;
  logic              b_exp_max;
  logic              subtract;

  // subnormals take exponent 1 without the hidden bit
  assign a_sign = a_wide[FP_W-1];
  assign b_sign = b_wide[FP_W-1];
  assign a_exp = {a_wide[FP_W-2-:EXP_W-1], a_wide[FRAC_W] | ~|a_wide[FP_W-2-:EXP_W]};
  assign b_exp = {b_wide[FP_W-2-:EXP_W-1], b_wide[FRAC_W] | ~|b_wide[FP_W-2-:EXP_W]};
  assign a_mant = {|a_wide[FP_W-2-:EXP_W], a_wide[FRAC_W-1:0]};
  assign b_mant = {|b_wide[FP_W-2-:EXP_W], b_wide[FRAC_W-1:0]};

  assign a_exp_max = (&a_wide[FRAC_W+:F16_EXP_W]) && (fmt_f16 || (&a_wide[FP_W-2-:F16_PAD_W]));
  assign b_exp_max = (&b_wide[FRAC_W+:F16_EXP_W]) && (fmt_f16 || (&b_wide[FP_W-2-:F16_PAD_W]));

  assign a_nan = a_exp_max && (|a_wide[FRAC_W-1:0]);
  assign b_nan = b_exp_max && (|b_wide[FRAC_W-1:0]);
  assign a_inf = a_exp_max && !(|a_wide[FRAC_W-1:0]);
  assign b_inf = b_exp_max && !(|b_wide[FRAC_W-1:0]);

  assign subtract = a_sign ^ b_sign;

  logic [  EXP_W-1:0] diff_ab;
  logic [  EXP_W-1:0] diff_ba;
  logic               b_larger;
  logic [  EXP_W-1:0] exp_diff;
  logic [SHIFT_W-1:0] shift;
  logic [  EXP_W-1:0] big_exp;
  logic               big_sign;
  logic [ MANT_W-1:0] big_mant;
  logic [ MANT_W-1:0] small_mant;

  // Order by magnitude, so the subtraction never goes negative. Both exponent differences are
  // formed beside the compare, which then only selects one.
  assign diff_ab = a_exp - b_exp;
  assign diff_ba = b_exp - a_exp;
  assign b_larger = {b_exp, b_mant} > {a_exp, a_mant};
  assign exp_diff = b_larger ? diff_ba : diff_ab;
  assign shift = (|exp_diff[EXP_W-1:SHIFT_W]) ? '1 : exp_diff[SHIFT_W-1:0];

  assign big_exp = b_larger ? b_exp : a_exp;
  assign big_sign = b_larger ? b_sign : a_sign;
  assign big_mant = b_larger ? b_mant : a_mant;
  assign small_mant = b_larger ? a_mant : b_mant;

  logic [ EXT_W-2:0] shifted;
  logic [MANT_W-1:0] sticky_mask;
  logic [ EXT_W-1:0] aligned;

  // align, the sticky bit comes from a mask decoded in parallel with the shifter
  assign shifted = {small_mant, 2'b00} >> shift;

  always_comb begin
    for (int unsigned i = 0; i < MANT_W; i++) begin
      sticky_mask[i] = (i + 3) <= 32'(shift);
    end
  end

  assign aligned = {shifted, |(small_mant & sticky_mask)};

  logic [SUM_W-1:0] sum;

  assign sum = {1'b0, big_mant, 3'b000} + ({1'b0, aligned} ^ {SUM_W{subtract}}) + SUM_W'(subtract);

  logic                  s1_valid_q;
  logic      [SUM_W-1:0] s1_sum_q;
  logic      [EXP_W-1:0] s1_exp_q;
  logic                  s1_sign_q;
  logic                  s1_subtract_q;
  logic                  s1_nan_q;
  logic                  s1_inf_q;
  logic                  s1_inf_sign_q;
  fold_fmt_e             s1_fmt_q;
  logic      [TAG_W-1:0] s1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_sum_q <= sum;
    s1_exp_q <= big_exp;
    s1_sign_q <= big_sign;
    s1_subtract_q <= subtract;
    s1_nan_q <= a_nan || b_nan || (a_inf && b_inf && subtract);
    s1_inf_q <= a_inf || b_inf;
    s1_inf_sign_q <= a_inf ? a_sign : b_sign;
    s1_fmt_q <= fmt_i;
    s1_tag_q <= tag_i;
  end

  // stage 2: normalize, round, pack

  logic             carry;
  logic [ LZ_W-1:0] count;
  logic [EXP_W-1:0] floor;
  logic [ LZ_W-1:0] zeros;
  logic [EXT_W-1:0] norm_left;
  logic [EXT_W-1:0] norm_right;
  logic [  EXP_W:0] exp_left;
  logic [  EXP_W:0] exp_right;

  assign carry = s1_sum_q[SUM_W-1];

  // The left shift stops at exponent 1, so subnormals fall out unshifted.
  assign count = leading_zeros(s1_sum_q[EXT_W-1:0]);
  assign floor = s1_exp_q - 1'b1;
  assign zeros = (floor < EXP_W'(count)) ? LZ_W'(floor) : count;
  assign norm_left = s1_sum_q[EXT_W-1:0] << zeros;
  assign exp_left = {1'b0, s1_exp_q} - (EXP_W + 1)'(zeros);

  assign norm_right = {s1_sum_q[SUM_W-1:2], |s1_sum_q[1:0]};
  assign exp_right = {1'b0, s1_exp_q} + 1'b1;

  logic [ EXT_W-1:0] norm;
  logic [   EXP_W:0] norm_exp;
  logic [MANT_W-1:0] mant;
  logic [ EXP_W-1:0] exp_max;
  logic              lsb;
  logic              guard;
  logic              sticky;
  logic [  FP_W-2:0] below_lsb;
  logic              round_up;
  logic [  FP_W-2:0] magnitude;
  logic              overflow;
  logic              result_sign;
  logic [  FP_W-1:0] wide;
  logic [  FP_W-1:0] result;

  assign norm = carry ? norm_right : norm_left;
  assign norm_exp = carry ? exp_right : exp_left;
  assign mant = norm[EXT_W-1-:MANT_W];
  assign exp_max = (s1_fmt_q == FOLD_F16) ? F16_EXP_ONES : EXP_ONES;

  // Each format rounds once at its own LSB. The bits below it are forced to ones, so that the
  // one increment at bit 0 carries into the LSB, and packing drops them.
  always_comb begin
    unique case (s1_fmt_q)
      FOLD_BF16: begin
        lsb = norm[BF16_LSB];
        guard = norm[BF16_LSB-1];
        sticky = |norm[BF16_LSB-2:0];
        below_lsb = (FP_W - 1)'({BF16_LOW_W{1'b1}});
      end
      FOLD_F16: begin
        lsb = norm[F16_LSB];
        guard = norm[F16_LSB-1];
        sticky = |norm[F16_LSB-2:0];
        below_lsb = (FP_W - 1)'({F16_LOW_W{1'b1}});
      end
      default: begin
        lsb = mant[0];
        guard = norm[2];
        sticky = norm[1] || norm[0];
        below_lsb = '0;
      end
    endcase
  end

  // round to nearest even, carries run into the exponent field
  assign round_up = guard && (sticky || lsb);
  assign magnitude = ({(mant[MANT_W-1] ? norm_exp[EXP_W-1:0] : EXP_W'(0)), mant[FRAC_W-1:0]}
      | below_lsb) + (FP_W - 1)'(round_up);
  assign overflow = norm_exp >= {1'b0, exp_max};

  // exact cancellation gives +0
  assign result_sign = s1_sign_q && !(s1_subtract_q && (s1_sum_q == '0));

  always_comb begin
    if (s1_inf_q) begin
      wide = {s1_inf_sign_q, exp_max, {FRAC_W{1'b0}}};
    end else if (overflow) begin
      wide = {s1_sign_q, exp_max, {FRAC_W{1'b0}}};
    end else begin
      wide = {result_sign, magnitude};
    end
  end

  // pack
  always_comb begin
    unique case (s1_fmt_q)
      FOLD_BF16: begin
        result = {{(FP_W - HALF_W) {1'b0}}, s1_nan_q ? BF16_QNAN : wide[FP_W-1-:HALF_W]};
      end
      FOLD_F16: begin
        result = {
          {(FP_W - HALF_W) {1'b0}},
          s1_nan_q ? F16_QNAN : {wide[FP_W-1], wide[FRAC_W+:F16_EXP_W], wide[F16_LOW_W+:F16_FRAC_W]}
        };
      end
      default: begin
        result = s1_nan_q ? FP_QNAN : wide;
      end
    endcase
  end

  logic             s2_valid_q;
  logic [ FP_W-1:0] s2_sum_q;
  logic [TAG_W-1:0] s2_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_sum_q <= result;
    s2_tag_q <= s1_tag_q;
  end

  assign out_valid_o = s2_valid_q;
  assign sum_o = s2_sum_q;
  assign tag_o = s2_tag_q;

  // checks
`ifndef SYNTHESIS
  function automatic logic is_nan(logic [FP_W-2:0] bits, fold_fmt_e fmt);
    unique case (fmt)
      FOLD_BF16: return (&bits[HALF_W-2-:EXP_W]) && (|bits[HALF_W-EXP_W-2:0]);
      FOLD_F16:  return (&bits[HALF_W-2-:F16_EXP_W]) && (|bits[F16_FRAC_W-1:0]);
      default:   return (&bits[FP_W-2-:EXP_W]) && (|bits[FRAC_W-1:0]);
    endcase
  endfunction

  function automatic logic [FP_W-1:0] quiet_nan(fold_fmt_e fmt);
    unique case (fmt)
      FOLD_BF16: return FP_W'(BF16_QNAN);
      FOLD_F16:  return FP_W'(F16_QNAN);
      default:   return FP_QNAN;
    endcase
  endfunction
`endif

  `DDB_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `DDB_ASSERT(a_in_known, in_valid_i |-> !$isunknown({fmt_i, a_i, b_i, tag_i}))
  `DDB_ASSERT(a_fmt_float, in_valid_i |-> fmt_i inside {FOLD_F32, FOLD_BF16, FOLD_F16})
  `DDB_ASSERT(a_out_known, out_valid_o |-> !$isunknown({sum_o, tag_o}))
  `DDB_ASSERT(a_latency, in_valid_i |-> ##2 out_valid_o)
  `DDB_ASSERT(a_no_spurious, out_valid_o |-> $past(in_valid_i, 2))
  `DDB_ASSERT(a_nan_canonical,
              out_valid_o && is_nan(sum_o[FP_W-2:0], $past(fmt_i, 2))
              |-> sum_o == quiet_nan($past(fmt_i, 2)))
  `DDB_ASSERT(a_half_upper_zero,
              out_valid_o && ($past(fmt_i, 2) inside {FOLD_BF16, FOLD_F16})
              |-> sum_o[FP_W-1:HALF_W] == '0)

endmodule
