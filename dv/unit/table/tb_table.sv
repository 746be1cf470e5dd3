module tb_table;
  import ddb_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic fold_rd_valid;
  logic fold_rd_ready;
  logic [MEMBER_W-1:0] fold_rd_member;
  logic fold_wr_valid;
  logic fold_wr_ready;
  logic [MEMBER_W-1:0] fold_wr_member;
  logic [DATA_W-1:0] fold_wr_data;
  logic res_rd_valid;
  logic res_rd_ready;
  logic [MEMBER_W-1:0] res_rd_row;
  logic res_wr_valid;
  logic res_wr_ready;
  logic [MEMBER_W-1:0] res_wr_row;
  logic [DATA_W-1:0] res_wr_data;
  logic [DATA_W-1:0] rd_data;

  ddb_result_table dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fold_rd_valid_i (fold_rd_valid),
      .fold_rd_ready_o (fold_rd_ready),
      .fold_rd_member_i(fold_rd_member),
      .fold_wr_valid_i (fold_wr_valid),
      .fold_wr_ready_o (fold_wr_ready),
      .fold_wr_member_i(fold_wr_member),
      .fold_wr_data_i  (fold_wr_data),
      .res_rd_valid_i  (res_rd_valid),
      .res_rd_ready_o  (res_rd_ready),
      .res_rd_row_i    (res_rd_row),
      .res_wr_valid_i  (res_wr_valid),
      .res_wr_ready_o  (res_wr_ready),
      .res_wr_row_i    (res_wr_row),
      .res_wr_data_i   (res_wr_data),
      .rd_data_o       (rd_data)
  );

  always #5 clk_i = !clk_i;

  // reference rows, and the expected data of the read granted last cycle
  logic [DATA_W-1:0] ref_rows[TABLE_ROWS];
  logic [TABLE_ROWS-1:0] ref_known;
  logic expect_valid;
  logic [DATA_W-1:0] expect_data;
  int unsigned res_rd_wait;
  int unsigned res_wr_wait;
  int unsigned fold_rd_wait;
  int unsigned fold_wr_wait;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned fold_refused;

  // requests from flops on clk_i, so a gated row sees them change on the same edge
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fold_rd_valid <= 1'b0;
      fold_wr_valid <= 1'b0;
      res_rd_valid  <= 1'b0;
      res_wr_valid  <= 1'b0;
    end else begin
      if (!fold_rd_valid || fold_rd_ready) begin
        fold_rd_valid  <= ($urandom % 100) < 90;
        fold_rd_member <= MEMBER_W'($urandom);
      end
      if (!fold_wr_valid || fold_wr_ready) begin
        fold_wr_valid  <= ($urandom % 100) < 90;
        fold_wr_member <= MEMBER_W'($urandom);
        fold_wr_data   <= {$urandom, $urandom};
      end
      // a result read may change its row while it waits
      if (!res_rd_valid || res_rd_ready) begin
        res_rd_valid <= ($urandom % 100) < 50;
      end
      res_rd_row <= MEMBER_W'($urandom);
      if (!res_wr_valid || res_wr_ready) begin
        res_wr_valid <= ($urandom % 100) < 50;
        res_wr_row   <= MEMBER_W'($urandom);
        res_wr_data  <= {$urandom, $urandom};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      logic [DATA_W-1:0] next_rows[TABLE_ROWS];
      int unsigned raddr;
      int unsigned waddr;
      logic read;
      logic write;
      logic [DATA_W-1:0] wdata;

      if (expect_valid && (rd_data !== expect_data)) begin
        $error("read data %h, expected %h", rd_data, expect_data);
        errors++;
      end
      if (expect_valid) reads_checked++;

      read = 1'b0;
      write = 1'b0;
      raddr = 0;
      waddr = 0;
      wdata = '0;
      if (fold_rd_valid && fold_rd_ready) begin
        read  = 1'b1;
        raddr = NUM_MEMBERS + 32'(fold_rd_member);
      end
      if (res_rd_valid && res_rd_ready) begin
        if (read) begin
          $error("two reads granted");
          errors++;
        end
        read  = 1'b1;
        raddr = 32'(res_rd_row);
      end
      if (fold_wr_valid && fold_wr_ready) begin
        write = 1'b1;
        waddr = NUM_MEMBERS + 32'(fold_wr_member);
        wdata = fold_wr_data;
      end
      if (res_wr_valid && res_wr_ready) begin
        if (write) begin
          $error("two writes granted");
          errors++;
        end
        write = 1'b1;
        waddr = 32'(res_wr_row);
        wdata = res_wr_data;
      end

      if (write) begin
        ref_rows[waddr] <= wdata;
        ref_known[waddr] <= 1'b1;
      end
      expect_valid <= read && (ref_known[raddr] || (write && (waddr == raddr)));
      expect_data <= (write && (waddr == raddr)) ? wdata : ref_rows[raddr];

      // waits
      res_rd_wait  <= (res_rd_valid && !res_rd_ready) ? res_rd_wait + 1 : 0;
      res_wr_wait  <= (res_wr_valid && !res_wr_ready) ? res_wr_wait + 1 : 0;
      fold_rd_wait <= (fold_rd_valid && !fold_rd_ready) ? fold_rd_wait + 1 : 0;
      fold_wr_wait <= (fold_wr_valid && !fold_wr_ready) ? fold_wr_wait + 1 : 0;
      if (fold_rd_valid && !fold_rd_ready) fold_refused++;
      if (res_rd_wait > TABLE_WAIT_MAX || res_wr_wait > TABLE_WAIT_MAX) begin
        $error("result access waited %0d and %0d cycles", res_rd_wait, res_wr_wait);
        errors++;
      end
      if (fold_rd_wait > 1 || fold_wr_wait > 1) begin
        $error("fold access waited %0d and %0d cycles", fold_rd_wait, fold_wr_wait);
        errors++;
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_known = '0;
    expect_valid = 1'b0;
    res_rd_wait = 0;
    res_wr_wait = 0;
    fold_rd_wait = 0;
    fold_wr_wait = 0;
    errors = 0;
    reads_checked = 0;
    fold_refused = 0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (CYCLES) @(posedge clk_i);
    if (reads_checked < CYCLES / 2 || fold_refused == 0) begin
      $error("too little traffic: %0d reads checked, %0d fold refusals", reads_checked,
             fold_refused);
      errors++;
    end
    if (errors == 0) $display("PASS table: %0d reads checked", reads_checked);
    else $display("FAIL table: %0d errors", errors);
    $finish;
  end

endmodule
