`include "ddb_assert.svh"

module ddb_fold_top
  import ddb_pkg::*;
#(
    localparam int unsigned DONE_W = (FOLD_DONE > 1) ? $clog2(FOLD_DONE) : 1
) (
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // completion of an episode
    input  logic                     alloc_valid_i,
    input  fold_job_t                alloc_job_i,
    input  logic      [MEMBER_W-1:0] alloc_home_i,
    output logic      [  DONE_W-1:0] alloc_index_o,

    // entry of an episode, for the local sum
    input  fold_tag_t              lookup_tag_i,
    output logic                   lookup_hit_o,
    output logic      [DONE_W-1:0] lookup_index_o,

    // local sum
    input logic              local_valid_i,
    input logic [DONE_W-1:0] local_index_i,
    input logic [  FP_W-1:0] local_value_i,

    // entries whose local sum sits in a fold row
    output logic [FOLD_DONE-1:0]               wait_o,
    output logic [FOLD_DONE-1:0][MEMBER_W-1:0] home_o,
    input  logic                               fetch_valid_i,
    input  logic [   DONE_W-1:0]               fetch_index_i,

    // adds of the top tree
    output logic              add_valid_o,
    output logic [  FP_W-1:0] add_a_o,
    output logic [  FP_W-1:0] add_b_o,
    input  logic              add_take_i,
    output logic [DONE_W-1:0] add_index_o,
    output logic [       2:0] add_slot_o,
    input  logic              sum_valid_i,
    input  logic [DONE_W-1:0] sum_index_i,
    input  logic [       2:0] sum_slot_i,
    input  logic [  FP_W-1:0] sum_i,

    // abort of a group
    input logic               cancel_valid_i,
    input logic [GROUP_W-1:0] cancel_group_i,

    // scheduler view
    output logic [FOLD_DONE_FREE_W-1:0]              free_o,
    output logic [       FOLD_DONE-1:0]              busy_o,
    output logic [       FOLD_DONE-1:0][GROUP_W-1:0] group_o,

    // finished episodes
    input  logic      out_ready_i,
    output logic      up_valid_o,
    output msg_t      up_msg_o,
    output logic      dj_valid_o,
    output down_job_t dj_o,
    output logic      retire_up_o,
    output logic      retire_dj_o
);

  localparam int unsigned SLOTS = NUM_CHILDREN + 1;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;

  // slots of the top tree: the local sum, then the child partials in port order
  localparam logic [2:0] SLOT_LOCAL = 3'd0;
  localparam logic [2:0] SLOT_C0 = 3'd1;
  localparam logic [2:0] SLOT_C1 = 3'd2;
  localparam logic [2:0] SLOT_C2 = 3'd3;
  localparam logic [2:0] SLOT_C3 = 3'd4;

  typedef struct packed {
    fold_tag_t               tag;
    logic                    root;
    logic                    send;
    logic [NUM_CHILDREN-1:0] children;
    logic [MEMBER_W-1:0]     home;
  } entry_t;

  logic   [FOLD_DONE-1:0]                      valid_q;
  entry_t [FOLD_DONE-1:0]                      entry_q;
  logic   [FOLD_DONE-1:0][SLOTS-1:0]           present_q;
  logic   [FOLD_DONE-1:0][SLOTS-1:0]           ready_q;
  logic   [FOLD_DONE-1:0][SLOTS-1:0][FP_W-1:0] value_q;
  logic   [FOLD_DONE-1:0]                      local_q;
  logic   [FOLD_DONE-1:0]                      fetch_q;

  logic   [FOLD_DONE-1:0]                      cancel_hit;
  logic   [FOLD_DONE-1:0]                      free_now;
  logic                                        alloc_any;

  // a lone NaN passes up without an add, so the result is made canonical here
  function automatic logic [FP_W-1:0] canonical(logic [FP_W-1:0] value);
    logic nan;
    nan = (&value[FP_W-2-:EXP_W]) && (|value[FRAC_W-1:0]);
    canonical = nan ? FP_QNAN : value;
  endfunction

  // free entry
  always_comb begin
    alloc_index_o = '0;
    alloc_any = 1'b0;
    for (int e = FOLD_DONE - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        alloc_index_o = DONE_W'(e);
        alloc_any = 1'b1;
      end
    end
  end

  // lookup, including the entry being opened
  always_comb begin
    lookup_hit_o = alloc_valid_i && (lookup_tag_i == {
        alloc_job_i.group, alloc_job_i.epoch, alloc_job_i.sense});
    lookup_index_o = alloc_index_o;
    for (int e = 0; e < FOLD_DONE; e++) begin
      if (valid_q[e] && (entry_q[e].tag == lookup_tag_i)) begin
        lookup_hit_o   = 1'b1;
        lookup_index_o = DONE_W'(e);
      end
    end
  end

  // entry state as it stands this cycle, with a new entry, a returning sum and the local sum
  logic [FOLD_DONE-1:0]                      eff_valid;
  logic [FOLD_DONE-1:0][SLOTS-1:0]           eff_present;
  logic [FOLD_DONE-1:0][SLOTS-1:0]           eff_ready;
  logic [FOLD_DONE-1:0][SLOTS-1:0][FP_W-1:0] eff_value;

  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      logic opening;
      opening = alloc_valid_i && (alloc_index_o == DONE_W'(e));
      eff_valid[e] = valid_q[e] || opening;
      eff_present[e] = present_q[e];
      eff_ready[e] = ready_q[e];
      eff_value[e] = value_q[e];
      if (opening) begin
        eff_present[e] = {alloc_job_i.child_mask, |alloc_job_i.member_mask};
        eff_ready[e] = {{NUM_CHILDREN{1'b1}}, 1'b0};
        eff_value[e][SLOT_C0] = alloc_job_i.acc[FP_W-1:0];
        eff_value[e][SLOT_C1] = alloc_job_i.acc[DATA_W-1-:FP_W];
        eff_value[e][SLOT_C2] = alloc_job_i.park[FP_W-1:0];
        eff_value[e][SLOT_C3] = alloc_job_i.park[DATA_W-1-:FP_W];
      end
      if (sum_valid_i && (sum_index_i == DONE_W'(e))) begin
        eff_ready[e][sum_slot_i] = 1'b1;
        eff_value[e][sum_slot_i] = sum_i;
      end
      if (local_valid_i && (local_index_i == DONE_W'(e))) begin
        eff_ready[e][SLOT_LOCAL] = 1'b1;
        eff_value[e][SLOT_LOCAL] = local_value_i;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      cancel_hit[e] = cancel_valid_i && valid_q[e] && (entry_q[e].tag.group == cancel_group_i);
      wait_o[e] = valid_q[e] && present_q[e][SLOT_LOCAL] && !local_q[e] && !fetch_q[e];
      home_o[e] = entry_q[e].home;
      busy_o[e] = valid_q[e];
      group_o[e] = entry_q[e].tag.group;
    end
  end

  // top tree steps: A = L + C0, B = C1 + C2, D = A + B, F = D + C3
  logic [FOLD_DONE-1:0]           step_valid;
  logic [FOLD_DONE-1:0][     2:0] step_left;
  logic [FOLD_DONE-1:0][     2:0] step_right;
  logic [FOLD_DONE-1:0]           finished;
  logic [FOLD_DONE-1:0][FP_W-1:0] result;

  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      logic [SLOTS-1:0] p;
      logic [SLOTS-1:0] r;
      logic [2:0] left;
      logic [2:0] right;
      logic [2:0] last;
      logic pair_a;
      logic pair_b;
      p = eff_present[e];
      r = eff_ready[e];
      pair_a = p[SLOT_LOCAL] && p[SLOT_C0];
      pair_b = p[SLOT_C1] && p[SLOT_C2];
      left = p[SLOT_LOCAL] ? SLOT_LOCAL : SLOT_C0;
      right = p[SLOT_C1] ? SLOT_C1 : SLOT_C2;
      last = SLOT_C0;
      for (int s = 3; s >= 0; s--) begin
        if (p[s]) last = 3'(s);
      end

      step_valid[e] = 1'b0;
      step_left[e]  = SLOT_LOCAL;
      step_right[e] = SLOT_C0;
      if (pair_a && r[SLOT_LOCAL] && r[SLOT_C0]) begin
        step_valid[e] = 1'b1;
      end else if (pair_b && r[SLOT_C1] && r[SLOT_C2]) begin
        step_valid[e] = 1'b1;
        step_left[e]  = SLOT_C1;
        step_right[e] = SLOT_C2;
      end else if (!pair_a && !pair_b && (p[SLOT_LOCAL] || p[SLOT_C0]) &&
                   (p[SLOT_C1] || p[SLOT_C2]) && r[left] && r[right]) begin
        step_valid[e] = 1'b1;
        step_left[e]  = left;
        step_right[e] = right;
      end else if (($countones(p[3:0]) == 1) && p[SLOT_C3] && r[last] && r[SLOT_C3]) begin
        step_valid[e] = 1'b1;
        step_left[e]  = last;
        step_right[e] = SLOT_C3;
      end
      step_valid[e] = step_valid[e] && eff_valid[e];

      // one slot left, or none
      finished[e] = eff_valid[e] && ($countones(p) <= 1) && ((p & ~r) == '0);
      result[e] = FP_NEG_ZERO;
      for (int s = 0; s < SLOTS; s++) begin
        if (p[s]) result[e] = eff_value[e][s];
      end
      result[e] = canonical(result[e]);
    end
  end

  // one add per cycle, lowest entry first
  always_comb begin
    add_valid_o = 1'b0;
    add_index_o = '0;
    for (int e = FOLD_DONE - 1; e >= 0; e--) begin
      if (step_valid[e] && !cancel_hit[e]) begin
        add_valid_o = 1'b1;
        add_index_o = DONE_W'(e);
      end
    end
    add_slot_o = step_left[add_index_o];
    add_a_o = eff_value[add_index_o][step_left[add_index_o]];
    add_b_o = eff_value[add_index_o][step_right[add_index_o]];
  end

  // output
  logic                out_any;
  logic   [DONE_W-1:0] out_index;
  logic                out_drop;
  logic                out_valid;
  logic                out_fire;
  entry_t              out_entry;
  entry_t              alloc_entry;

  assign alloc_entry.tag = {alloc_job_i.group, alloc_job_i.epoch, alloc_job_i.sense};
  assign alloc_entry.root = alloc_job_i.root;
  assign alloc_entry.send = alloc_job_i.send;
  assign alloc_entry.children = alloc_job_i.child_mask;
  assign alloc_entry.home = alloc_home_i;

  // an output that was offered and not taken stays on the port
  logic              offer_q;
  logic [DONE_W-1:0] offer_index_q;

  always_comb begin
    out_any   = 1'b0;
    out_index = '0;
    for (int e = FOLD_DONE - 1; e >= 0; e--) begin
      if (finished[e] && !cancel_hit[e]) begin
        out_any   = 1'b1;
        out_index = DONE_W'(e);
      end
    end
    if (offer_q && finished[offer_index_q] && !cancel_hit[offer_index_q]) begin
      out_index = offer_index_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      offer_index_q <= '0;
    end else begin
      offer_q <= out_valid && !out_fire;
      offer_index_q <= out_index;
    end
  end

  assign out_entry  = valid_q[out_index] ? entry_q[out_index] : alloc_entry;

  // an ARRIVE whose parent link was down at completion is dropped, as the engine drops its own
  assign out_drop   = !out_entry.root && !out_entry.send;
  assign out_valid  = out_any;
  assign out_fire   = out_valid && (out_ready_i || out_drop);
  assign up_valid_o = out_valid && !out_entry.root && !out_drop;
  assign dj_valid_o = out_valid && out_entry.root;

  always_comb begin
    up_msg_o = '0;
    up_msg_o.ftype = FLIT_ARRIVE;
    up_msg_o.group = FLIT_GROUP_W'(out_entry.tag.group);
    up_msg_o.sense = out_entry.tag.sense;
    up_msg_o.epoch = out_entry.tag.epoch;
    up_msg_o.op = OP_FADD;
    up_msg_o.operand = {{(DATA_W - FP_W) {1'b0}}, result[out_index]};

    dj_o = '0;
    dj_o.kind = DJ_RELEASE;
    dj_o.group = out_entry.tag.group;
    dj_o.epoch = out_entry.tag.epoch;
    dj_o.sense = out_entry.tag.sense;
    dj_o.outcome = OUT_RELEASED;
    dj_o.local_members = 1'b1;
    dj_o.child_ports = out_entry.children;
    dj_o.op = OP_FADD;
    dj_o.result = {{(DATA_W - FP_W) {1'b0}}, result[out_index]};
  end

  // an entry that leaves, sent or cancelled, hands its output reservation back
  always_comb begin
    retire_up_o = 1'b0;
    retire_dj_o = 1'b0;
    for (int e = 0; e < FOLD_DONE; e++) begin
      logic root;
      logic send;
      root = valid_q[e] ? entry_q[e].root : alloc_entry.root;
      send = valid_q[e] ? entry_q[e].send : alloc_entry.send;
      free_now[e] = cancel_hit[e] || (out_fire && (out_index == DONE_W'(e)));
      if (free_now[e]) begin
        retire_up_o = retire_up_o || (!root && send);
        retire_dj_o = retire_dj_o || root;
      end
    end
  end

  always_comb begin
    free_o = '0;
    for (int e = 0; e < FOLD_DONE; e++) begin
      free_o = free_o + FOLD_DONE_FREE_W'(!valid_q[e]);
    end
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      present_q <= '0;
      ready_q   <= '0;
      local_q   <= '0;
      fetch_q   <= '0;
    end else begin
      for (int e = 0; e < FOLD_DONE; e++) begin
        logic [SLOTS-1:0] present;
        logic [SLOTS-1:0] ready;
        logic opening;
        opening = alloc_valid_i && (alloc_index_o == DONE_W'(e));
        present = eff_present[e];
        ready   = eff_ready[e];
        if (add_valid_o && add_take_i && (add_index_o == DONE_W'(e))) begin
          ready[step_left[e]] = 1'b0;
          present[step_right[e]] = 1'b0;
        end
        present_q[e] <= present;
        ready_q[e]   <= ready;
        valid_q[e]   <= eff_valid[e] && !free_now[e];
        if (opening) begin
          local_q[e] <= 1'b0;
          fetch_q[e] <= 1'b0;
        end
        if (local_valid_i && (local_index_i == DONE_W'(e))) begin
          local_q[e] <= 1'b1;
        end
        if (fetch_valid_i && (fetch_index_i == DONE_W'(e))) begin
          fetch_q[e] <= 1'b1;
        end
      end
    end
  end

  // entry data
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      if (alloc_valid_i && (alloc_index_o == DONE_W'(e))) begin
        entry_q[e] <= alloc_entry;
      end
      value_q[e] <= eff_value[e];
    end
  end

  // checks
  logic unused_top;
  assign unused_top = ^{alloc_job_i.count, alloc_job_i.complete, alloc_job_i.member, alloc_job_i.operand, out_entry.home};

  logic [FOLD_DONE-1:0] same_group;

  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      same_group[e] = entry_q[e].tag.group == alloc_job_i.group;
    end
  end

  `DDB_ASSERT(a_alloc_room, alloc_valid_i |-> alloc_any)
  `DDB_ASSERT(a_alloc_no_cancel, !(alloc_valid_i && cancel_valid_i))
  `DDB_ASSERT(a_one_entry_per_group, alloc_valid_i |-> !(|(busy_o & same_group)))
  `DDB_ASSERT(
      a_local_once,
      local_valid_i |-> valid_q[local_index_i] && !local_q[local_index_i] && present_q[local_index_i][SLOT_LOCAL])
  `DDB_ASSERT(a_sum_slot_busy,
              sum_valid_i |-> valid_q[sum_index_i] && !ready_q[sum_index_i][sum_slot_i])
  `DDB_ASSERT(a_out_one, !(up_valid_o && dj_valid_o))
  `DDB_ASSERT(a_up_hold, up_valid_o && !out_ready_i |=> up_valid_o || $past(cancel_valid_i))
  `DDB_ASSERT(a_dj_hold, dj_valid_o && !out_ready_i |=> dj_valid_o || $past(cancel_valid_i))
  `DDB_ASSERT_KNOWN(a_known_valid, {up_valid_o, dj_valid_o, add_valid_o})

endmodule
