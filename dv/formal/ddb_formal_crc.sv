module ddb_formal_crc
  import ddb_pkg::*;
(
    input logic             clk_i,
    input logic [PHY_W-1:0] data_i,
    input logic [PHY_W-1:0] error_i
);

  localparam int unsigned BODY_BEATS = FLIT_BEATS - 1;
  localparam int unsigned BEAT_W = $clog2(FLIT_BEATS);

  // reset for the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // one flit body, sent once clean and once with an error in at most one beat
  logic [BEAT_W-1:0] beat_q;
  logic              body;
  logic              errored_q;
  logic [ PHY_W-1:0] clean_crc;
  logic [ PHY_W-1:0] errored_crc;

  assign body = rst_n && (beat_q < BEAT_W'(BODY_BEATS));

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      beat_q <= '0;
      errored_q <= 1'b0;
    end else if (body) begin
      beat_q <= beat_q + BEAT_W'(1);
      errored_q <= errored_q || (error_i != '0);
    end
  end

  always_comb begin
    if (started_q) begin
      a_one_errored_beat : assume ((error_i == '0) || (body && !errored_q));
    end
  end

  ddb_crc32 u_clean (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(body),
      .start_i(body && (beat_q == '0)),
      .data_i (data_i),
      .crc_o  (clean_crc)
  );

  ddb_crc32 u_errored (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(body),
      .start_i(body && (beat_q == '0)),
      .data_i (data_i ^ error_i),
      .crc_o  (errored_crc)
  );

  // an error in the crc beat itself is seen directly, so only the body needs proof
  always_comb begin
    if (started_q && (beat_q == BEAT_W'(BODY_BEATS)) && errored_q) begin
      p_crc_detects_beat_error : assert (clean_crc != errored_crc);
    end
  end

endmodule
