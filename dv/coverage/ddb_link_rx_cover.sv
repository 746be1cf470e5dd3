module ddb_link_rx_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic peer_valid_i,
    input logic activate_i,
    input logic ack_again_i
);

  `include "ddb_assert.svh"

  // an acknowledgment repeated for a good flit outside activation is one for a duplicate number
  `DDB_COVER(c_duplicate_sequence, peer_valid_i && ack_again_i && !activate_i)

endmodule
