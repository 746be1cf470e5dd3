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
    output logic              add_right_o,
    input  logic              sum_valid_i,
    input  logic [DONE_W-1:0] sum_index_i,
    input  logic              sum_right_i,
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

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;

  typedef struct packed {
    fold_tag_t               tag;
    logic                    root;
    logic                    send;
    logic [NUM_CHILDREN-1:0] children;
    logic [MEMBER_W-1:0]     home;
  } entry_t;

  // adds still to issue and operands still to come for ((L + C0) + (C1 + C2)) + C3
  typedef struct packed {
    logic local_wait;
    logic left_add;
    logic right_add;
    logic join_add;
    logic last_add;
    logic left_busy;
    logic right_busy;
    logic left_any;
    logic last_any;
    logic result_left;
    logic result_c3;
  } plan_t;

  logic   [FOLD_DONE-1:0]           valid_q;
  entry_t [FOLD_DONE-1:0]           entry_q;
  plan_t  [FOLD_DONE-1:0]           plan_q;
  logic   [FOLD_DONE-1:0]           fetch_q;
  // the left value holds L, then L + C0, the join and the result; the right value C1 + C2
  logic   [FOLD_DONE-1:0][FP_W-1:0] left_q;
  logic   [FOLD_DONE-1:0][FP_W-1:0] right_q;
  logic   [FOLD_DONE-1:0][FP_W-1:0] c0_q;
  logic   [FOLD_DONE-1:0][FP_W-1:0] c2_q;
  logic   [FOLD_DONE-1:0][FP_W-1:0] c3_q;

  logic   [FOLD_DONE-1:0]           cancel_hit;
  logic   [FOLD_DONE-1:0]           free_now;
  logic                             alloc_any;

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

  // plan of a new entry
  logic  [NUM_CHILDREN-1:0] child;
  logic  [        FP_W-1:0] child_value[NUM_CHILDREN];
  logic                     member_any;
  plan_t                    alloc_plan;

  always_comb begin
    child = alloc_job_i.child_mask;
    child_value[0] = alloc_job_i.acc[FP_W-1:0];
    child_value[1] = alloc_job_i.acc[DATA_W-1-:FP_W];
    child_value[2] = alloc_job_i.park[FP_W-1:0];
    child_value[3] = alloc_job_i.park[DATA_W-1-:FP_W];
    member_any = |alloc_job_i.member_mask;
    alloc_plan = '0;
    alloc_plan.local_wait = member_any;
    alloc_plan.left_add = member_any && child[0];
    alloc_plan.right_add = child[1] && child[2];
    alloc_plan.left_any = member_any || child[0];
    alloc_plan.join_add = alloc_plan.left_any && (child[1] || child[2]);
    alloc_plan.last_any = alloc_plan.left_any || child[1] || child[2];
    alloc_plan.last_add = alloc_plan.last_any && child[3];
    alloc_plan.result_left = alloc_plan.left_any || alloc_plan.last_add;
    alloc_plan.result_c3 = !alloc_plan.last_any && child[3];
  end

  // entry state as it stands this cycle, with a new entry, a returning sum and the local sum
  logic  [FOLD_DONE-1:0]           opening;
  plan_t [FOLD_DONE-1:0]           plan;
  logic  [FOLD_DONE-1:0][FP_W-1:0] left;
  logic  [FOLD_DONE-1:0][FP_W-1:0] right;
  logic  [FOLD_DONE-1:0][FP_W-1:0] c0;
  logic  [FOLD_DONE-1:0][FP_W-1:0] c2;
  logic  [FOLD_DONE-1:0][FP_W-1:0] c3;
  logic  [FOLD_DONE-1:0]           eff_valid;

  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      opening[e] = alloc_valid_i && (alloc_index_o == DONE_W'(e));
      eff_valid[e] = valid_q[e] || opening[e];
      plan[e] = opening[e] ? alloc_plan : plan_q[e];
      left[e] = opening[e] ? child_value[0] : left_q[e];
      right[e] = opening[e] ? (child[1] ? child_value[1] : child_value[2]) : right_q[e];
      c0[e] = opening[e] ? child_value[0] : c0_q[e];
      c2[e] = opening[e] ? child_value[2] : c2_q[e];
      c3[e] = opening[e] ? child_value[3] : c3_q[e];
      if (sum_valid_i && (sum_index_i == DONE_W'(e))) begin
        if (sum_right_i) begin
          plan[e].right_busy = 1'b0;
          right[e] = sum_i;
        end else begin
          plan[e].left_busy = 1'b0;
          left[e] = sum_i;
        end
      end
      if (local_valid_i && (local_index_i == DONE_W'(e))) begin
        plan[e].local_wait = 1'b0;
        left[e] = local_value_i;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      cancel_hit[e] = cancel_valid_i && valid_q[e] && (entry_q[e].tag.group == cancel_group_i);
      wait_o[e] = valid_q[e] && plan_q[e].local_wait && !fetch_q[e];
      home_o[e] = entry_q[e].home;
      busy_o[e] = valid_q[e];
      group_o[e] = entry_q[e].tag.group;
    end
  end

  // next add of each entry, in tree order
  typedef enum logic [1:0] {
    ADD_LEFT  = 2'd0,
    ADD_RIGHT = 2'd1,
    ADD_JOIN  = 2'd2,
    ADD_LAST  = 2'd3
  } add_e;

  logic [FOLD_DONE-1:0]           step_valid;
  add_e [FOLD_DONE-1:0]           step_kind;
  logic [FOLD_DONE-1:0]           finished;
  logic [FOLD_DONE-1:0][FP_W-1:0] result;

  always_comb begin
    for (int e = 0; e < FOLD_DONE; e++) begin
      plan_t p;
      logic  left_done;
      logic  right_done;
      p = plan[e];
      left_done = !p.local_wait && !p.left_add && !p.left_busy;
      right_done = !p.right_add && !p.right_busy;

      step_valid[e] = 1'b1;
      step_kind[e] = ADD_LEFT;
      if (p.left_add && !p.local_wait) begin
        step_kind[e] = ADD_LEFT;
      end else if (p.right_add) begin
        step_kind[e] = ADD_RIGHT;
      end else if (p.join_add && left_done && right_done) begin
        step_kind[e] = ADD_JOIN;
      end else if (p.last_add && !p.join_add && (p.left_any ? left_done : right_done)) begin
        step_kind[e] = ADD_LAST;
      end else begin
        step_valid[e] = 1'b0;
      end
      step_valid[e] = step_valid[e] && eff_valid[e];

      finished[e]   = eff_valid[e] && left_done && right_done && !p.join_add && !p.last_add;
      if (p.result_left) begin
        result[e] = left[e];
      end else if (p.last_any) begin
        result[e] = right[e];
      end else if (p.result_c3) begin
        result[e] = c3[e];
      end else begin
        result[e] = FP_NEG_ZERO;
      end
      result[e] = canonical(result[e]);
    end
  end

  // one add per cycle, lowest entry first
  add_e add_kind;

  always_comb begin
    add_valid_o = 1'b0;
    add_index_o = '0;
    for (int e = FOLD_DONE - 1; e >= 0; e--) begin
      if (step_valid[e] && !cancel_hit[e]) begin
        add_valid_o = 1'b1;
        add_index_o = DONE_W'(e);
      end
    end
    add_kind = step_kind[add_index_o];
    add_right_o = add_kind == ADD_RIGHT;
    unique case (add_kind)
      ADD_LEFT: begin
        add_a_o = left[add_index_o];
        add_b_o = c0[add_index_o];
      end
      ADD_RIGHT: begin
        add_a_o = right[add_index_o];
        add_b_o = c2[add_index_o];
      end
      ADD_JOIN: begin
        add_a_o = left[add_index_o];
        add_b_o = right[add_index_o];
      end
      default: begin
        add_a_o = plan[add_index_o].left_any ? left[add_index_o] : right[add_index_o];
        add_b_o = c3[add_index_o];
      end
    endcase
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
      valid_q <= '0;
      plan_q  <= '0;
      fetch_q <= '0;
    end else begin
      for (int e = 0; e < FOLD_DONE; e++) begin
        plan_t p;
        p = plan[e];
        if (add_valid_o && add_take_i && (add_index_o == DONE_W'(e))) begin
          unique case (add_kind)
            ADD_LEFT: begin
              p.left_add  = 1'b0;
              p.left_busy = 1'b1;
            end
            ADD_RIGHT: begin
              p.right_add  = 1'b0;
              p.right_busy = 1'b1;
            end
            ADD_JOIN: begin
              p.join_add  = 1'b0;
              p.left_busy = 1'b1;
            end
            default: begin
              p.last_add  = 1'b0;
              p.left_busy = 1'b1;
            end
          endcase
        end
        plan_q[e]  <= p;
        valid_q[e] <= eff_valid[e] && !free_now[e];
        if (opening[e]) begin
          fetch_q[e] <= 1'b0;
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
      if (opening[e]) begin
        entry_q[e] <= alloc_entry;
        c0_q[e] <= c0[e];
        c2_q[e] <= c2[e];
        c3_q[e] <= c3[e];
      end
      left_q[e]  <= left[e];
      right_q[e] <= right[e];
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
  `DDB_ASSERT(a_local_once,
              local_valid_i |-> valid_q[local_index_i] && plan_q[local_index_i].local_wait)
  `DDB_ASSERT(
      a_sum_busy,
      sum_valid_i |-> valid_q[sum_index_i] && (sum_right_i ? plan_q[sum_index_i].right_busy : plan_q[sum_index_i].left_busy))
  `DDB_ASSERT(a_out_one, !(up_valid_o && dj_valid_o))
  `DDB_ASSERT(a_up_hold, up_valid_o && !out_ready_i |=> up_valid_o || $past(cancel_valid_i))
  `DDB_ASSERT(a_dj_hold, dj_valid_o && !out_ready_i |=> dj_valid_o || $past(cancel_valid_i))
  `DDB_ASSERT_KNOWN(a_known_valid, {up_valid_o, dj_valid_o, add_valid_o})

endmodule
