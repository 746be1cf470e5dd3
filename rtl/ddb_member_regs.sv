`include "ddb_assert.svh"

module ddb_member_regs
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // accepted arrival
    input logic                park_valid_i,
    input logic [MEMBER_W-1:0] park_member_i,
    input logic [ GROUP_W-1:0] park_group_i,
    input logic [TENANT_W-1:0] park_tenant_i,
    input logic                park_waiting_i,

    // engine decision
    input logic          dec_valid_i,
    input arr_decision_t dec_i,

    // episode release or abort
    input  logic            rel_valid_i,
    output logic            rel_ready_o,
    input  member_release_t rel_i,
    output logic [NUM_MEMBERS-1:0] rel_members_o,

    // release write into a free result row
    output logic                    res_wr_valid_o,
    input  logic                    res_wr_ready_i,
    output logic [RESULT_ROW_W-1:0] res_wr_row_o,
    output logic [      DATA_W-1:0] res_wr_data_o,

    // state of the member at the head of the read queue
    input  logic                         sample_valid_i,
    input  logic          [MEMBER_W-1:0] sample_member_i,
    output member_state_t                sample_state_o,

    output logic [NUM_MEMBERS-1:0]              pending_o,
    output logic [NUM_MEMBERS-1:0]              counted_o,
    output logic [NUM_MEMBERS-1:0][GROUP_W-1:0] group_o,
    output logic [NUM_MEMBERS-1:0]              wake_o
);

  member_state_t [NUM_MEMBERS-1:0] state;

  logic [MEMBER_W-1:0] dec_member;
  logic dec_count;
  logic rel_released;
  logic [NUM_MEMBERS-1:0] rel_hit;
  logic rel_apply;
  logic alloc;

  assign dec_member = dec_i.member[MEMBER_W-1:0];
  assign dec_count = dec_valid_i && dec_i.counted;
  assign rel_released = rel_i.outcome == OUT_RELEASED;

  // the response slot of a decision is the port's business
  logic unused_dec_tag;
  assign unused_dec_tag = ^dec_i.tag;

  // members of the released or aborted episode
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      rel_hit[m] = rel_valid_i && state[m].flags.counted &&
          (state[m].entry.group == rel_i.group) && (state[m].episode.epoch == rel_i.epoch) &&
          (!rel_i.match_sense || (state[m].episode.sense == rel_i.sense));
    end
  end

  // row allocation
  logic [ NUM_MEMBERS-1:0] free_d;
  logic [ NUM_MEMBERS-1:0] free_q;
  logic [RESULT_ROW_W-1:0] free_row;

  always_comb begin
    free_row = '0;
    for (int m = NUM_MEMBERS - 1; m >= 0; m--) begin
      if (free_q[m]) begin
        free_row = RESULT_ROW_W'(m);
      end
    end
  end

  // an abort writes no row, so it never waits for the table
  assign res_wr_valid_o = rel_valid_i && rel_released && (rel_hit != '0);
  assign res_wr_row_o = free_row;
  assign res_wr_data_o = rel_i.result;
  assign rel_ready_o = !res_wr_valid_o || res_wr_ready_i;
  assign rel_apply = rel_valid_i && rel_ready_o;
  assign alloc = res_wr_valid_o && res_wr_ready_i;
  assign rel_members_o = rel_apply ? rel_hit : '0;

  // row drop
  // The engine counts at most one arrival per cycle, so one comparison of every member's row
  // against the dropped row decides whether the row goes back to the free mask.
  logic drop;
  logic [RESULT_ROW_W-1:0] drop_row;
  logic [NUM_MEMBERS-1:0] drop_shared;
  logic drop_free;

  assign drop = dec_count && state[dec_member].flags.row_valid;
  assign drop_row = state[dec_member].row;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      drop_shared[m] = state[m].flags.row_valid && (state[m].row == drop_row) &&
          (dec_member != MEMBER_W'(m));
    end
  end

  assign drop_free = drop && (drop_shared == '0);

  always_comb begin
    free_d = free_q;
    if (alloc) begin
      free_d[free_row] = 1'b0;
    end
    if (drop_free) begin
      free_d[drop_row] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  // The gates open during reset so that the gated flops see a clock edge while it is asserted.
  // Simulation applies an asynchronous reset only on its falling edge, which never happens when
  // reset starts low, and the gated clock would otherwise stay quiet.
  logic reset_open;
  assign reset_open = !rst_ni;

  // per-member state
  // A park needs an idle member while decisions and releases need a pending one, so at most one
  // of them hits a member in any cycle. A raised wake line implies an idle member, so a read
  // clears it only when the state it samples shows the outcome.
  for (genvar m = 0; m < NUM_MEMBERS; m++) begin : g_member
    logic park_hit;
    logic dec_hit;
    logic rel_take;
    logic read_clear;
    member_flags_t flags_d;
    member_flags_t flags_q;
    member_entry_t entry_q;
    member_episode_t episode_q;
    logic [RESULT_ROW_W-1:0] row_q;
    logic flags_clk;
    logic entry_clk;
    logic episode_clk;
    logic row_clk;

    assign park_hit = park_valid_i && (park_member_i == MEMBER_W'(m));
    assign dec_hit = dec_valid_i && (dec_member == MEMBER_W'(m));
    assign rel_take = rel_apply && rel_hit[m];
    assign read_clear = sample_valid_i && (sample_member_i == MEMBER_W'(m)) &&
        !state[m].flags.pending;

    // flags
    always_comb begin
      flags_d = flags_q;
      if (read_clear) begin
        flags_d.wake = 1'b0;
      end

      if (park_hit) begin
        flags_d.pending = 1'b1;
        flags_d.counted = 1'b0;
        flags_d.wake = 1'b0;
        flags_d.outcome = OUT_NONE;
      end

      if (dec_hit) begin
        if (dec_i.counted) begin
          flags_d.counted   = 1'b1;
          flags_d.row_valid = 1'b0;
        end else begin
          flags_d.pending = 1'b0;
          flags_d.outcome = dec_i.outcome;
        end
      end

      if (rel_take) begin
        flags_d.pending = 1'b0;
        flags_d.counted = 1'b0;
        flags_d.outcome = rel_i.outcome;
        flags_d.wake = entry_q.waiting;
        flags_d.row_valid = rel_released;
      end
    end

    ddb_clock_gate u_flags_gate (
        .clk_i    (clk_i),
        .en_i     (park_hit || dec_hit || rel_take || read_clear || reset_open),
        .test_en_i(1'b0),
        .clk_o    (flags_clk)
    );

    always_ff @(posedge flags_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        flags_q <= '0;
      end else begin
        flags_q <= flags_d;
      end
    end

    // arrival fields
    ddb_clock_gate u_entry_gate (
        .clk_i    (clk_i),
        .en_i     (park_hit || reset_open),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q <= '0;
      end else begin
        entry_q <= '{waiting: park_waiting_i, tenant: park_tenant_i, group: park_group_i};
      end
    end

    // episode of the counted arrival
    ddb_clock_gate u_episode_gate (
        .clk_i    (clk_i),
        .en_i     ((dec_hit && dec_i.counted) || reset_open),
        .test_en_i(1'b0),
        .clk_o    (episode_clk)
    );

    always_ff @(posedge episode_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        episode_q <= '0;
      end else begin
        episode_q <= '{epoch: dec_i.epoch, sense: dec_i.sense};
      end
    end

    // result row
    ddb_clock_gate u_row_gate (
        .clk_i    (clk_i),
        .en_i     ((rel_take && rel_released) || reset_open),
        .test_en_i(1'b0),
        .clk_o    (row_clk)
    );

    always_ff @(posedge row_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else begin
        row_q <= free_row;
      end
    end

    assign state[m] = '{flags: flags_q, entry: entry_q, episode: episode_q, row: row_q};

    `DDB_ASSERT(a_counted_no_row, flags_q.counted |-> !flags_q.row_valid)
    `DDB_ASSERT(a_held_not_free, flags_q.row_valid |-> !free_q[row_q])
  end

  // read view and member vectors
  always_comb begin
    sample_state_o = '0;
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      if (sample_member_i == MEMBER_W'(m)) begin
        sample_state_o = state[m];
      end
    end
  end

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      pending_o[m] = state[m].flags.pending;
      counted_o[m] = state[m].flags.counted;
      group_o[m] = state[m].entry.group;
      wake_o[m] = state[m].flags.wake;
    end
  end

  // checks
  `DDB_ASSERT(a_counted_pending, (counted_o & ~pending_o) == '0)
  `DDB_ASSERT(a_wake_idle, (wake_o & pending_o) == '0)
  `DDB_ASSERT(a_park_idle, park_valid_i |-> !pending_o[park_member_i])
  `DDB_ASSERT(a_dec_range, dec_valid_i |-> (32'(dec_i.member) < NUM_MEMBERS))
  `DDB_ASSERT(a_dec_queued, dec_valid_i |-> pending_o[dec_member] && !counted_o[dec_member])
  `DDB_ASSERT(a_dec_group, dec_valid_i && dec_i.counted |-> group_o[dec_member] == dec_i.group)
  `DDB_ASSERT(a_dec_park, dec_valid_i |-> !(park_valid_i && (park_member_i == dec_member)))
  `DDB_ASSERT(a_rel_outcome, rel_valid_i |-> rel_i.outcome != OUT_NONE)
  `DDB_ASSERT(a_rel_dec, !(dec_valid_i && rel_hit[dec_member]))
  `DDB_ASSERT(a_rel_stable, rel_valid_i && !rel_ready_o |=> rel_valid_i && $stable(rel_i))
  `DDB_ASSERT(a_free_row_exists, res_wr_valid_o |-> free_q != '0)
  `DDB_ASSERT(a_drop_not_free, drop |-> !free_q[drop_row])
  `DDB_ASSERT_KNOWN(a_known_wake, wake_o)
  `DDB_ASSERT_KNOWN(a_known_write, {res_wr_valid_o, rel_ready_o})

`ifndef SYNTHESIS
  // every row is either free or held by at least one member, never both
  logic [NUM_MEMBERS-1:0] held_rows;

  always_comb begin
    held_rows = '0;
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      if (state[m].flags.row_valid) begin
        held_rows[state[m].row] = 1'b1;
      end
    end
  end

  `DDB_ASSERT(a_rows_accounted, (held_rows ^ free_q) == '1)
`endif

endmodule
