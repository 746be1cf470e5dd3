module tb_alu;
  import ddb_pkg::*;

  localparam int unsigned TAG_W = 20;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_PAIRS = 4000;
  localparam int unsigned BUBBLE_VECTORS = 4000;
  localparam int unsigned ROTATE_VECTORS = 6000;
  localparam int unsigned MAX_ERRORS_SHOWN = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no result after %0d cycles", cycle);
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR %s", message);
    end
  endtask

  // vector files
  typedef struct {
    fold_fmt_e       fmt;
    logic [FP_W-1:0] a;
    logic [FP_W-1:0] b;
    logic [FP_W-1:0] expected;
  } vector_t;

  vector_t add_vectors[$];
  vector_t max_vectors[$];
  vector_t half_max_vectors[$];

  function automatic string format_name(fold_fmt_e fmt);
    unique case (fmt)
      FOLD_BF16: return "bf16";
      FOLD_F16: return "f16";
      default: return "f32";
    endcase
  endfunction

  // FP32 files hold "a b expected", the others "format a b expected"
  task automatic load(string path, bit with_format, ref vector_t vectors[$]);
    int    file;
    int    fields;
    string line;
    string name;
    vector_t vector;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      name = "f32";
      if (with_format) begin
        fields = $sscanf(line, "%s %h %h %h", name, vector.a, vector.b, vector.expected) - 1;
      end else begin
        fields = $sscanf(line, "%h %h %h", vector.a, vector.b, vector.expected);
      end
      vector.fmt = FOLD_F32;
      if (name == "bf16") vector.fmt = FOLD_BF16;
      else if (name == "f16") vector.fmt = FOLD_F16;
      else if (name != "f32") fields = 0;
      if (fields != 3) begin
        $fatal(1, "bad line in %s: %s", path, line);
      end
      vectors.push_back(vector);
    end
    $fclose(file);
    if (vectors.size() == 0) begin
      $fatal(1, "no vectors in %s", path);
    end
  endtask

  // combine alu
  op_e               alu_op;
  logic [DATA_W-1:0] alu_acc;
  logic [DATA_W-1:0] alu_operand;
  logic [DATA_W-1:0] alu_result;

  ddb_combine_alu u_alu (
      .op_i     (alu_op),
      .acc_i    (alu_acc),
      .operand_i(alu_operand),
      .result_o (alu_result)
  );

  function automatic logic [DATA_W-1:0] integer_model(op_e op, logic [DATA_W-1:0] a,
                                                      logic [DATA_W-1:0] b);
    logic [32:0] low;
    logic [31:0] high;
    logic [DATA_W:0] difference;
    case (op)
      OP_ADD: begin
        low  = {1'b0, a[31:0]} + {1'b0, b[31:0]};
        high = a[63:32] + b[63:32] + 32'(low[32]);
        return {high, low[31:0]};
      end
      OP_MIN_S: return (longint'(a) < longint'(b)) ? a : b;
      OP_MAX_S: return (longint'(a) > longint'(b)) ? a : b;
      OP_MIN_U: begin
        difference = {1'b0, a} - {1'b0, b};
        return difference[DATA_W] ? a : b;
      end
      OP_MAX_U: begin
        difference = {1'b0, a} - {1'b0, b};
        return difference[DATA_W] ? b : a;
      end
      OP_AND: return a & b;
      OP_OR: return a | b;
      OP_XOR: return a ^ b;
      default: return '0;
    endcase
  endfunction

  task automatic check_alu(op_e op, logic [DATA_W-1:0] a, logic [DATA_W-1:0] b,
                           logic [DATA_W-1:0] expected);
    alu_op = op;
    alu_acc = a;
    alu_operand = b;
    #1;
    if (alu_result !== expected) begin
      fail($sformatf(
           "alu %s acc %h operand %h: result %h, expected %h", op.name(), a, b, alu_result, expected
           ));
    end
  endtask

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    word = {$urandom(), $urandom()};
    unique case ($urandom_range(
        0, 5
    ))
      0: word = word >> $urandom_range(0, 63);
      1: word = ~(word >> $urandom_range(0, 63));
      2: word = {{32{word[31]}}, word[31:0]};
      default: ;
    endcase
    return word;
  endfunction

  logic [DATA_W-1:0] corners[] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'hFFFF_FFFF_FFFF_FFFE,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFE,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'h0000_0000_FFFF_FFFF,
      64'hFFFF_FFFF_0000_0000,
      64'h0000_0001_0000_0000,
      64'h5555_5555_5555_5555,
      64'hAAAA_AAAA_AAAA_AAAA
  };

  op_e integer_ops[] = '{OP_ADD, OP_MIN_S, OP_MIN_U, OP_MAX_S, OP_MAX_U, OP_AND, OP_OR, OP_XOR};

  task automatic test_integer();
    logic [DATA_W-1:0] a;
    logic [DATA_W-1:0] b;
    int unsigned checked = 0;
    foreach (integer_ops[i]) begin
      foreach (corners[j]) begin
        foreach (corners[k]) begin
          check_alu(integer_ops[i], corners[j], corners[k], integer_model(
                    integer_ops[i], corners[j], corners[k]));
          checked++;
        end
      end
      for (int unsigned n = 0; n < RANDOM_PAIRS; n++) begin
        a = random_word();
        unique case ($urandom_range(
            0, 3
        ))
          0: b = a;
          1: b = a ^ (64'(1) << $urandom_range(0, 63));
          2: b = {a[63:32], $urandom()};
          default: b = random_word();
        endcase
        check_alu(integer_ops[i], a, b, integer_model(integer_ops[i], a, b));
        checked++;
      end
    end
    $display("integer operators: %0d checks", checked);
  endtask

  // operators without an arrival combine give zero, FADD, BADD and HADD included
  task automatic test_no_combine();
    logic [DATA_W-1:0] a;
    logic [DATA_W-1:0] b;
    for (int unsigned code = 0; code < 2 ** OP_W; code++) begin
      if (op_e'(code) inside {OP_ADD, OP_MIN_S, OP_MIN_U, OP_MAX_S, OP_MAX_U, OP_AND, OP_OR,
                              OP_XOR, OP_FMAX, OP_BMAX, OP_HMAX}) begin
        continue;
      end
      for (int unsigned n = 0; n < 64; n++) begin
        a = random_word();
        b = random_word();
        check_alu(op_e'(code), a, b, '0);
      end
    end
  endtask

  task automatic test_fmax();
    logic [DATA_W-1:0] a;
    logic [DATA_W-1:0] b;
    logic [DATA_W-1:0] expected;
    foreach (max_vectors[i]) begin
      // upper halves must be ignored
      a = {(i % 2 == 0) ? 32'h0 : $urandom(), max_vectors[i].a};
      b = {(i % 3 == 0) ? 32'h0 : $urandom(), max_vectors[i].b};
      expected = FP32_EN ? {32'h0, max_vectors[i].expected} : '0;
      check_alu(OP_FMAX, a, b, expected);
    end
    if (FP32_EN) begin
      $display("fmax: %0d vectors", max_vectors.size());
    end else begin
      $display("fmax: %0d vectors, fp32 disabled so every result is 0", max_vectors.size());
    end
  endtask

  // the upper 48 bits of a narrow operand must be ignored
  task automatic test_half_max();
    logic [DATA_W-1:0] a;
    logic [DATA_W-1:0] b;
    logic [DATA_W-1:0] expected;
    op_e op;
    int unsigned count[fold_fmt_e];
    foreach (half_max_vectors[i]) begin
      op = (half_max_vectors[i].fmt == FOLD_F16) ? OP_HMAX : OP_BMAX;
      a = {(i % 4 == 0) ? 48'h0 : {16'($urandom()), $urandom()}, half_max_vectors[i].a[15:0]};
      b = {(i % 5 == 0) ? 48'h0 : {16'($urandom()), $urandom()}, half_max_vectors[i].b[15:0]};
      expected = FP32_EN ? {48'h0, half_max_vectors[i].expected[15:0]} : '0;
      check_alu(op, a, b, expected);
      count[half_max_vectors[i].fmt]++;
    end
    if (FP32_EN) begin
      $display("bmax: %0d vectors, hmax: %0d vectors", count[FOLD_BF16], count[FOLD_F16]);
    end else begin
      $display("bmax: %0d vectors, hmax: %0d vectors, fp32 disabled so every result is 0",
               count[FOLD_BF16], count[FOLD_F16]);
    end
  endtask

  // adder in every format
  logic             add_valid;
  fold_fmt_e        add_fmt;
  logic [ FP_W-1:0] add_a;
  logic [ FP_W-1:0] add_b;
  logic [TAG_W-1:0] add_tag;
  logic             sum_valid;
  logic [ FP_W-1:0] sum;
  logic [TAG_W-1:0] sum_tag;

  ddb_fp32_add #(
      .TAG_W(TAG_W)
  ) u_add (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (add_valid),
      .fmt_i      (add_fmt),
      .a_i        (add_a),
      .b_i        (add_b),
      .tag_i      (add_tag),
      .out_valid_o(sum_valid),
      .sum_o      (sum),
      .tag_o      (sum_tag)
  );

  // expected valid and tag two cycles after the input
  logic        [      1:0] model_valid;
  logic        [TAG_W-1:0] model_tag        [2];
  int unsigned             sums_checked = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid <= '0;
    end else begin
      model_valid  <= {model_valid[0], add_valid};
      model_tag[1] <= model_tag[0];
      model_tag[0] <= add_tag;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (sum_valid !== model_valid[1]) begin
        fail($sformatf("adder valid %b at cycle %0d, expected %b", sum_valid, cycle, model_valid[1]
             ));
      end else if (sum_valid) begin
        if (sum_tag !== model_tag[1]) begin
          fail($sformatf("adder tag %0d, expected %0d", sum_tag, model_tag[1]));
        end else if (sum !== add_vectors[sum_tag].expected) begin
          fail($sformatf(
               "%s add %h + %h = %h, expected %h",
               format_name(add_vectors[sum_tag].fmt),
               add_vectors[sum_tag].a,
               add_vectors[sum_tag].b,
               sum,
               add_vectors[sum_tag].expected
               ));
        end
        sums_checked++;
      end
    end
  end

  // narrow operands get random upper halves, which the sum must not show
  task automatic issue(int index);
    logic [FP_W-1:0] upper_a;
    logic [FP_W-1:0] upper_b;
    upper_a = (add_vectors[index].fmt == FOLD_F32) ? '0 : {16'($urandom()), 16'h0};
    upper_b = (add_vectors[index].fmt == FOLD_F32) ? '0 : {16'($urandom()), 16'h0};
    add_valid <= 1'b1;
    add_fmt <= add_vectors[index].fmt;
    add_a <= add_vectors[index].a | upper_a;
    add_b <= add_vectors[index].b | upper_b;
    add_tag <= TAG_W'(index);
  endtask

  task automatic idle();
    add_valid <= 1'b0;
    add_fmt <= fold_fmt_e'($urandom_range(0, 3));
    add_a <= $urandom();
    add_b <= $urandom();
    add_tag <= TAG_W'($urandom());
  endtask

  task automatic drain();
    idle();
    repeat (4) @(negedge clk);
  endtask

  int format_index[fold_fmt_e][$];

  task automatic test_fadd();
    int unsigned start_count;

    foreach (add_vectors[i]) begin
      format_index[add_vectors[i].fmt].push_back(i);
    end
    if (format_index.size() != 3) begin
      $fatal(1, "add vectors in %0d formats, expected 3", format_index.size());
    end

    // back to back
    start_count = sums_checked;
    foreach (add_vectors[i]) begin
      @(negedge clk);
      issue(i);
    end
    @(negedge clk);
    drain();
    if (sums_checked - start_count != add_vectors.size()) begin
      fail($sformatf(
           "back to back: %0d sums for %0d vectors", sums_checked - start_count, add_vectors.size()
           ));
    end

    // random gaps
    start_count = sums_checked;
    for (int i = 0; i < BUBBLE_VECTORS; i++) begin
      @(negedge clk);
      while ($urandom_range(
          0, 2
      ) == 0) begin
        idle();
        @(negedge clk);
      end
      issue($urandom_range(0, add_vectors.size() - 1));
    end
    @(negedge clk);
    drain();
    if (sums_checked - start_count != BUBBLE_VECTORS) begin
      fail($sformatf(
           "with gaps: %0d sums for %0d vectors", sums_checked - start_count, BUBBLE_VECTORS));
    end

    // every add in another format than the one before it
    start_count = sums_checked;
    for (int i = 0; i < ROTATE_VECTORS; i++) begin
      fold_fmt_e fmt;
      int index;
      fmt = fold_fmt_e'(1 + (i + i / 3) % 3);
      index = format_index[fmt][$urandom_range(0, format_index[fmt].size() - 1)];
      @(negedge clk);
      issue(index);
    end
    @(negedge clk);
    drain();
    if (sums_checked - start_count != ROTATE_VECTORS) begin
      fail($sformatf(
           "rotating formats: %0d sums for %0d vectors", sums_checked - start_count, ROTATE_VECTORS));
    end

    // reset with work in flight, then an input in the first cycle after it
    for (int i = 0; i < 2; i++) begin
      @(negedge clk);
      issue(i);
    end
    #2 rst_n = 1'b0;
    #1;
    if (sum_valid !== 1'b0) begin
      fail("adder output valid during reset");
    end
    @(negedge clk);
    idle();
    @(negedge clk);
    if (sum_valid !== 1'b0) begin
      fail("adder output valid during reset");
    end
    rst_n = 1'b1;
    start_count = sums_checked;
    issue(7);
    @(negedge clk);
    drain();
    if (sums_checked - start_count != 1) begin
      fail($sformatf("after reset: %0d sums for 1 vector", sums_checked - start_count));
    end

    $display("adder: %0d sums checked, %0d f32, %0d bf16 and %0d f16 vectors", sums_checked,
             format_index[FOLD_F32].size(), format_index[FOLD_BF16].size(),
             format_index[FOLD_F16].size());
  endtask

  initial begin
    string vector_dir;
    int    seed;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = "dv/tests/cases";
    load({vector_dir, "/fp32_add_vectors.txt"}, 1'b0, add_vectors);
    load({vector_dir, "/fp_formats_add_vectors.txt"}, 1'b1, add_vectors);
    load({vector_dir, "/fp32_max_vectors.txt"}, 1'b0, max_vectors);
    load({vector_dir, "/fp_formats_max_vectors.txt"}, 1'b1, half_max_vectors);
    if (add_vectors.size() >= 2 ** TAG_W) begin
      $fatal(1, "%0d add vectors do not fit the tag", add_vectors.size());
    end

    alu_op = OP_NONE;
    alu_acc = '0;
    alu_operand = '0;
    idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_integer();
    test_no_combine();
    test_fmax();
    test_half_max();
    test_fadd();

    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS tb_alu");
    $finish;
  end

endmodule
