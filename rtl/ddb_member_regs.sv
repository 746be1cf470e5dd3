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
    input  logic                park_valid_i,
    input  logic [MEMBER_W-1:0] park_member_i,
    input  logic [ GROUP_W-1:0] park_group_i,
    input  logic [TENANT_W-1:0] park_tenant_i,
    input  logic                park_waiting_i,
    output logic                park_busy_o,

    // engine decision
    input logic          dec_valid_i,
    input arr_decision_t dec_i,

    // episode release or abort
    input  logic                              rel_valid_i,
    output logic                              rel_ready_o,
    input  member_release_t                   rel_i,
    output logic            [NUM_MEMBERS-1:0] rel_members_o,

    // release write into a free result row
    output logic                    res_wr_valid_o,
    input  logic                    res_wr_ready_i,
    output logic [RESULT_ROW_W-1:0] res_wr_row_o,

    // member at the head of the read queue
    input  logic         [MEMBER_W-1:0] read_member_i,
    output member_view_t                read_view_o,

    // wake clear by the read sampled in the previous cycle
    input logic                clear_valid_i,
    input logic [MEMBER_W-1:0] clear_member_i,

    output logic [NUM_MEMBERS-1:0] wake_o
);

  member_view_t [NUM_MEMBERS-1:0] views;
  logic [NUM_MEMBERS-1:0] pending;
  logic [NUM_MEMBERS-1:0] rel_hit;
  logic [NUM_MEMBERS-1:0] drop_shared;

  // one-hot member selects, shared by the per-member writes and the read multiplexers
  logic [NUM_MEMBERS-1:0] park_select;
  logic [NUM_MEMBERS-1:0] dec_select;
  logic [NUM_MEMBERS-1:0] read_select;
  logic [NUM_MEMBERS-1:0] clear_select;

  function automatic logic [NUM_MEMBERS-1:0] onehot(logic [MEMBER_W-1:0] index);
    onehot = '0;
    onehot[index] = 1'b1;
  endfunction

  assign park_select = onehot(park_member_i);
  assign dec_select = onehot(dec_i.member[MEMBER_W-1:0]);
  assign read_select = onehot(read_member_i);
  assign clear_select = onehot(clear_member_i);

  logic [MEMBER_W-1:0] dec_member;
  logic dec_count;
  logic rel_released;
  logic rel_apply;
  logic alloc;

  assign dec_member = dec_i.member[MEMBER_W-1:0];
  assign dec_count = dec_valid_i && dec_i.counted;
  assign rel_released = rel_i.outcome == OUT_RELEASED;

  // the response slot of a decision is the port's business, and the result goes to the table
  logic unused_fields;
  assign unused_fields = ^{dec_i.tag, rel_i.result};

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
  assign rel_ready_o = !res_wr_valid_o || res_wr_ready_i;
  assign rel_apply = rel_valid_i && rel_ready_o;
  assign alloc = res_wr_valid_o && res_wr_ready_i;
  assign rel_members_o = rel_apply ? rel_hit : '0;

  // row drop
  // The engine counts at most one arrival per cycle, so one comparison of every member's row
  // against the dropped row decides whether the row goes back to the free mask.
  logic drop;
  logic drop_held;
  logic [RESULT_ROW_W-1:0] drop_row;
  logic drop_free;

  always_comb begin
    drop_held = 1'b0;
    drop_row  = '0;
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      drop_held = drop_held | (dec_select[m] & views[m].flags.row_valid);
      drop_row  = drop_row | ({RESULT_ROW_W{dec_select[m]}} & views[m].row);
    end
  end

  assign drop = dec_count && drop_held;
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

  // The gates of reset fields open during reset so that their flops see a clock edge while it is
  // asserted. Simulation applies an asynchronous reset only on its falling edge, which never
  // happens when reset starts low, and the gated clock would otherwise stay quiet. The open goes
  // to the test enable of the gate, which the cell ORs into its latch, so it needs no OR gate.
  logic reset_open;
  assign reset_open = !rst_ni;

  // per-member state
  // A park needs an idle member while decisions and releases need a pending one, so at most one
  // of them hits a member in any cycle. The arrival fields and the row are not reset, because
  // they are read only while the flags say that they were written.
  for (genvar m = 0; m < NUM_MEMBERS; m++) begin : g_member
    logic park_hit;
    logic dec_hit;
    logic dec_refuse;
    logic rel_take;
    logic read_clear;
    member_flags_t flags_d;
    member_flags_t flags_q;
    outcome_e outcome_q;
    member_entry_t entry_q;
    member_episode_t episode_q;
    logic [TENANT_W-1:0] tenant_q;
    logic [RESULT_ROW_W-1:0] row_q;
    logic flags_clk;
    logic outcome_clk;
    logic entry_clk;
    logic episode_clk;
    logic row_clk;

    assign park_hit = park_valid_i && park_select[m];
    assign dec_hit = dec_valid_i && dec_select[m];
    assign dec_refuse = dec_hit && !dec_i.counted;
    assign rel_take = rel_apply && rel_hit[m];
    assign read_clear = clear_valid_i && clear_select[m];

    // members of the released or aborted episode
    assign rel_hit[m] = rel_valid_i && flags_q.counted && (entry_q.group == rel_i.group) &&
        (episode_q.epoch == rel_i.epoch) && (!rel_i.match_sense || (episode_q.sense == rel_i.sense));
    assign drop_shared[m] = flags_q.row_valid && (row_q == drop_row) && !dec_select[m];

    // flags
    // Every event that opens this gate except a release leaves the wake bit clear, and a decision
    // finds it clear already, so the bit takes the release's waiting bit with no hold term.
    always_comb begin
      flags_d = flags_q;
      flags_d.wake = rel_take && entry_q.waiting;

      if (park_hit) begin
        flags_d.pending = 1'b1;
        flags_d.counted = 1'b0;
      end

      if (dec_hit) begin
        if (dec_i.counted) begin
          flags_d.counted   = 1'b1;
          flags_d.row_valid = 1'b0;
        end else begin
          flags_d.pending = 1'b0;
        end
      end

      if (rel_take) begin
        flags_d.pending = 1'b0;
        flags_d.counted = 1'b0;
        flags_d.row_valid = rel_released;
      end
    end

    ddb_clock_gate u_flags_gate (
        .clk_i    (clk_i),
        .en_i     (park_hit || dec_hit || rel_take || read_clear),
        .test_en_i(reset_open),
        .clk_o    (flags_clk)
    );

    always_ff @(posedge flags_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        flags_q <= '0;
      end else begin
        flags_q <= flags_d;
      end
    end

    // The outcome of the last decided arrival reads as OUT_NONE while the member is pending. Every
    // refusal code has bit 3 set and no release or abort code has, so bit 3 is the refusal select
    // itself and only the low bits need a multiplexer.
    ddb_clock_gate u_outcome_gate (
        .clk_i    (clk_i),
        .en_i     (dec_refuse || rel_take),
        .test_en_i(reset_open),
        .clk_o    (outcome_clk)
    );

    always_ff @(posedge outcome_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        outcome_q <= OUT_NONE;
      end else begin
        outcome_q <= outcome_e'({dec_refuse, dec_refuse ? dec_i.outcome[2:0] : rel_i.outcome[2:0]});
      end
    end

    // arrival fields, with the tenant that only the status read uses
    ddb_clock_gate u_entry_gate (
        .clk_i    (clk_i),
        .en_i     (park_hit),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q  <= '{waiting: park_waiting_i, group: park_group_i};
      tenant_q <= park_tenant_i;
    end

    // episode of the counted arrival
    ddb_clock_gate u_episode_gate (
        .clk_i    (clk_i),
        .en_i     (dec_hit && dec_i.counted),
        .test_en_i(reset_open),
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
        .en_i     (rel_take && rel_released),
        .test_en_i(1'b0),
        .clk_o    (row_clk)
    );

    always_ff @(posedge row_clk) begin
      row_q <= free_row;
    end

    assign views[m] = '{
            flags: flags_q,
            outcome: outcome_q,
            entry: entry_q,
            episode: episode_q,
            tenant: tenant_q,
            row: row_q
        };
    assign pending[m] = flags_q.pending;
    assign wake_o[m] = flags_q.wake;

    `DDB_ASSERT(a_counted_pending, flags_q.counted |-> flags_q.pending)
    `DDB_ASSERT(a_wake_idle, flags_q.wake |-> !flags_q.pending)
    `DDB_ASSERT(a_counted_no_row, flags_q.counted |-> !flags_q.row_valid)
    `DDB_ASSERT(a_held_not_free, flags_q.row_valid |-> !free_q[row_q])
  end

  assign park_busy_o = (pending & park_select) != '0;

  // read view
  member_view_t view;
  logic view_written;

  always_comb begin
    view = '0;
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      view = view | ({$bits(member_view_t) {read_select[m]}} & views[m]);
    end
    view_written = view.flags.pending || (view.outcome != OUT_NONE);
    read_view_o  = view;
    if (view.flags.pending) begin
      read_view_o.outcome = OUT_NONE;
    end
    if (!view_written) begin
      read_view_o.entry  = '0;
      read_view_o.tenant = '0;
    end
  end

  // checks
  `DDB_ASSERT(a_park_idle, park_valid_i |-> !pending[park_member_i])
  `DDB_ASSERT(a_dec_range, dec_valid_i |-> (32'(dec_i.member) < NUM_MEMBERS))
  `DDB_ASSERT(a_dec_queued, dec_valid_i |-> views[dec_member].flags.pending && !views[dec_member].flags.counted)
  `DDB_ASSERT(a_dec_group, dec_valid_i && dec_i.counted |-> views[dec_member].entry.group == dec_i.group)
  `DDB_ASSERT(a_dec_park, dec_valid_i |-> !(park_valid_i && (park_member_i == dec_member)))
  `DDB_ASSERT(a_rel_outcome, rel_valid_i |-> rel_i.outcome != OUT_NONE)
  `DDB_ASSERT(a_rel_code, rel_valid_i |-> !rel_i.outcome[3])
  `DDB_ASSERT(a_refusal_code, dec_valid_i && !dec_i.counted |-> dec_i.outcome[3])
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
      if (views[m].flags.row_valid) begin
        held_rows[views[m].row] = 1'b1;
      end
    end
  end

  `DDB_ASSERT(a_rows_accounted, (held_rows ^ free_q) == '1)
`endif

endmodule
