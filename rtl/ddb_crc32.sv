module ddb_crc32
  import ddb_pkg::*;
(
    input  logic             clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             valid_i,
    input  logic             start_i,
    input  logic [PHY_W-1:0] data_i,
    output logic [PHY_W-1:0] crc_o
);

  `include "ddb_assert.svh"

  localparam logic [PHY_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [PHY_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // reflected crc of one word, least significant byte first
  function automatic logic [PHY_W-1:0] crc_word(logic [PHY_W-1:0] current, logic [PHY_W-1:0] word);
    logic [PHY_W-1:0] value;
    value = current ^ word;
    for (int unsigned bit_index = 0; bit_index < PHY_W; bit_index++) begin
      value = (value >> 1) ^ (value[0] ? CRC_POLY : '0);
    end
    return value;
  endfunction

  logic [PHY_W-1:0] crc_d;
  logic [PHY_W-1:0] crc_q;
  logic [PHY_W-1:0] crc_base;

  assign crc_base = start_i ? CRC_INIT : crc_q;
  assign crc_d = valid_i ? crc_word(crc_base, data_i) : crc_q;
  assign crc_o = ~crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC_INIT;
    end else begin
      crc_q <= crc_d;
    end
  end

  `DDB_ASSERT(crc_start_has_valid, start_i |-> valid_i)
  `DDB_ASSERT_KNOWN(crc_state_known, crc_q)

endmodule
