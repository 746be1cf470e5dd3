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

  // word step network: gate g drives term PHY_W + g, and output bit b is term TAP[b]
  // 214 gates in 5 levels, written by dv/scripts/gen_crc32_network.py
  // verilog_format: off
  localparam int unsigned GATES = 214;
  localparam int unsigned GATE_LEFT[214] = '{
      0, 2, 1, 3, 4, 6, 10, 11, 12, 13, 14, 15, 18, 19, 8, 3,
      16, 17, 8, 4, 5, 7, 0, 6, 26, 27, 30, 31, 41, 2, 9, 18,
      15, 17, 17, 22, 28, 13, 21, 41, 1, 3, 4, 5, 10, 16, 19, 26,
      28, 32, 33, 33, 33, 37, 40, 42, 2, 6, 31, 35, 46, 48, 57, 62,
      3, 96, 56, 97, 4, 27, 34, 100, 102, 103, 38, 50, 106, 107, 10, 74,
      56, 85, 112, 27, 51, 115, 116, 117, 7, 37, 54, 70, 122, 2, 48, 73,
      126, 71, 1, 60, 65, 131, 18, 77, 134, 135, 19, 66, 138, 139, 5, 142,
      95, 6, 15, 50, 76, 147, 20, 33, 64, 93, 0, 25, 53, 155, 156, 157,
      1, 17, 58, 161, 162, 52, 76, 165, 13, 38, 168, 64, 169, 171, 14, 75,
      174, 175, 15, 37, 49, 58, 180, 181, 10, 53, 36, 60, 185, 187, 11, 53,
      190, 91, 192, 32, 44, 195, 91, 41, 67, 199, 0, 23, 47, 59, 203, 205,
      8, 43, 79, 209, 210, 20, 37, 56, 214, 215, 38, 58, 218, 219, 20, 55,
      77, 71, 224, 21, 60, 227, 228, 7, 63, 75, 231, 233, 19, 24, 73, 236,
      237, 239, 21, 55, 81, 243
  };
  localparam int unsigned GATE_RIGHT[214] = '{
      22, 7, 23, 5, 32, 9, 24, 25, 28, 29, 30, 31, 26, 27, 20, 21,
      23, 24, 35, 11, 12, 16, 40, 33, 34, 39, 44, 45, 42, 29, 14, 25,
      51, 38, 43, 45, 37, 36, 50, 54, 25, 20, 7, 49, 34, 39, 35, 38,
      42, 43, 44, 46, 47, 39, 48, 43, 36, 36, 57, 66, 55, 68, 61, 82,
      16, 36, 92, 98, 9, 33, 49, 101, 70, 104, 63, 68, 88, 108, 29, 110,
      78, 111, 113, 30, 52, 79, 92, 118, 13, 120, 121, 90, 123, 10, 62, 125,
      127, 128, 47, 64, 130, 132, 52, 87, 88, 136, 52, 83, 69, 140, 21, 69,
      143, 14, 145, 67, 146, 148, 24, 150, 151, 152, 12, 29, 154, 65, 70, 158,
      8, 160, 85, 69, 163, 59, 95, 166, 28, 53, 56, 67, 170, 172, 46, 86,
      94, 176, 25, 47, 178, 179, 71, 182, 44, 72, 59, 184, 186, 188, 45, 80,
      89, 191, 193, 40, 61, 196, 197, 58, 83, 200, 9, 46, 202, 80, 204, 206,
      29, 208, 84, 93, 211, 30, 213, 65, 94, 216, 40, 84, 90, 220, 34, 59,
      222, 223, 225, 49, 86, 89, 229, 34, 60, 81, 232, 234, 22, 63, 74, 87,
      238, 240, 72, 78, 242, 244
  };
  localparam int unsigned TAP[32] = '{
      99, 105, 109, 114, 119, 124, 129, 133, 137, 141, 144, 149, 153, 159, 164, 167,
      173, 177, 183, 189, 194, 198, 201, 207, 212, 217, 221, 226, 230, 235, 241, 245
  };
  // verilog_format: on
  localparam int unsigned TERMS = PHY_W + GATES;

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
  logic [PHY_W-1:0] network;
  logic [TERMS-1:0] term  /* verilator split_var */;

  assign crc_base = crc_q | {PHY_W{start_i}};

  // the ASAP7 build places the xor cells by hand, because the flow's delay mapping breaks a wide
  // xor network into and-or cells and loses the sharing
  for (genvar bit_index = 0; bit_index < PHY_W; bit_index++) begin : g_input
`ifdef DDB_ASAP7
    XOR2x2_ASAP7_75t_R u_xor (
        .A(crc_base[bit_index]),
        .B(data_i[bit_index]),
        .Y(term[bit_index])
    );
`else
    assign term[bit_index] = crc_base[bit_index] ^ data_i[bit_index];
`endif
  end

  for (genvar gate = 0; gate < GATES; gate++) begin : g_gate
`ifdef DDB_ASAP7
    XOR2x2_ASAP7_75t_R u_xor (
        .A(term[GATE_LEFT[gate]]),
        .B(term[GATE_RIGHT[gate]]),
        .Y(term[PHY_W+gate])
    );
`else
    assign term[PHY_W+gate] = term[GATE_LEFT[gate]] ^ term[GATE_RIGHT[gate]];
`endif
  end

  for (genvar bit_index = 0; bit_index < PHY_W; bit_index++) begin : g_tap
    assign network[bit_index] = term[TAP[bit_index]];
  end

  // the proofs read the bitwise loop, which the solvers take far faster than the network,
  // and simulation checks the network against the loop on every step
`ifdef DDB_SIZE_FORMAL
  assign crc_d = crc_word(crc_base, data_i);
`else
  assign crc_d = network;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CRC_INIT;
    end else if (valid_i) begin
      crc_q <= crc_d;
    end
  end

  assign crc_o = ~crc_q;

  `DDB_ASSERT(crc_start_has_valid, start_i |-> valid_i)
  `DDB_ASSERT(crc_network_step, valid_i |-> (network == crc_word(crc_base, data_i)))
  `DDB_ASSERT_KNOWN(crc_state_known, crc_q)

endmodule
