`include "ddb_assert.svh"

module ddb_reset_sync (
    input  logic clk_i,
    // disable iff in the assertion macros reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  `DDB_ASSERT(a_release_after_stages, $rose(rst_no) |-> $past(rst_ni, STAGES))
  `DDB_ASSERT_KNOWN(a_known_reset, rst_no)

endmodule
