module ddb_phy_model #(
  parameter int unsigned DELAY = 8
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // end a
  input  logic [31:0] a_tx_data_i,
  input  logic        a_tx_valid_i,
  output logic        a_tx_ready_o,
  output logic [31:0] a_rx_data_o,
  output logic        a_rx_valid_o,
  output logic        a_link_up_o,

  // end b
  input  logic [31:0] b_tx_data_i,
  input  logic        b_tx_valid_i,
  output logic        b_tx_ready_o,
  output logic [31:0] b_rx_data_o,
  output logic        b_rx_valid_o,
  output logic        b_link_up_o,

  // test controls
  input  logic        link_en_i,
  input  int unsigned skew_a_i,
  input  int unsigned skew_b_i,
  input  int unsigned corrupt_ab_i,
  input  int unsigned corrupt_ba_i,
  input  logic        toggle_ready_i,
  output int unsigned beats_ab_o,
  output int unsigned beats_ba_o,
  output int unsigned corrupted_ab_o,
  output int unsigned corrupted_ba_o
);

  // corrupt_*_i is the flit rate as 1 in N (0 never, 1 every beat); a beat is hit at 1 in 4N
  localparam int unsigned BEATS_PER_FLIT = 4;

  logic [DELAY-1:0]       ab_valid_q;
  logic [DELAY-1:0][31:0] ab_data_q;
  logic [DELAY-1:0]       ba_valid_q;
  logic [DELAY-1:0][31:0] ba_data_q;
  int unsigned            up_count_a_q;
  int unsigned            up_count_b_q;
  logic                   ready_a_q;
  logic                   ready_b_q;

  // link-up per end, rising after its own skew, falling at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_count_a_q <= 0;
      up_count_b_q <= 0;
    end else if (!link_en_i) begin
      up_count_a_q <= 0;
      up_count_b_q <= 0;
    end else begin
      if (up_count_a_q <= skew_a_i) up_count_a_q <= up_count_a_q + 1;
      if (up_count_b_q <= skew_b_i) up_count_b_q <= up_count_b_q + 1;
    end
  end

  assign a_link_up_o = link_en_i && (up_count_a_q > skew_a_i);
  assign b_link_up_o = link_en_i && (up_count_b_q > skew_b_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_a_q <= 1'b1;
      ready_b_q <= 1'b1;
    end else begin
      ready_a_q <= !toggle_ready_i || ($urandom % 4 != 0);
      ready_b_q <= !toggle_ready_i || ($urandom % 4 != 0);
    end
  end

  assign a_tx_ready_o = ready_a_q;
  assign b_tx_ready_o = ready_b_q;

  function automatic logic [31:0] damage(logic [31:0] data, int unsigned rate, output logic hit);
    hit = 1'b0;
    if (rate == 0) return data;
    if (rate == 1 || ($urandom % (BEATS_PER_FLIT * rate)) == 0) begin
      hit = 1'b1;
      return data ^ (32'h1 << ($urandom % 32));
    end
    return data;
  endfunction

  // fixed delay lines; a beat is lost when either end is down
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ab_valid_q <= '0;
      ba_valid_q <= '0;
      ab_data_q <= '0;
      ba_data_q <= '0;
      beats_ab_o <= 0;
      beats_ba_o <= 0;
      corrupted_ab_o <= 0;
      corrupted_ba_o <= 0;
    end else begin
      logic hit_ab;
      logic hit_ba;
      logic send_ab;
      logic send_ba;
      send_ab = a_tx_valid_i && a_tx_ready_o && a_link_up_o && b_link_up_o;
      send_ba = b_tx_valid_i && b_tx_ready_o && a_link_up_o && b_link_up_o;
      ab_valid_q <= {ab_valid_q[DELAY-2:0], send_ab};
      ba_valid_q <= {ba_valid_q[DELAY-2:0], send_ba};
      ab_data_q <= {ab_data_q[DELAY-2:0], damage(a_tx_data_i, send_ab ? corrupt_ab_i : 0, hit_ab)};
      ba_data_q <= {ba_data_q[DELAY-2:0], damage(b_tx_data_i, send_ba ? corrupt_ba_i : 0, hit_ba)};
      beats_ab_o <= beats_ab_o + send_ab;
      beats_ba_o <= beats_ba_o + send_ba;
      corrupted_ab_o <= corrupted_ab_o + hit_ab;
      corrupted_ba_o <= corrupted_ba_o + hit_ba;
    end
  end

  assign b_rx_valid_o = ab_valid_q[DELAY-1] && b_link_up_o;
  assign b_rx_data_o = ab_data_q[DELAY-1];
  assign a_rx_valid_o = ba_valid_q[DELAY-1] && a_link_up_o;
  assign a_rx_data_o = ba_data_q[DELAY-1];

endmodule
