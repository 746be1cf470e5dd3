`include "ddb_assert.svh"

module ddb_fold_top
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // completion of an episode
    input logic                     alloc_valid_i,
    input fold_job_t                alloc_job_i,
    input logic      [MEMBER_W-1:0] alloc_home_i,

    // entry of an episode, for the local sum
    input  fold_tag_t lookup_tag_i,
    output logic      lookup_hit_o,

    // local sum, and its last step under way
    input logic            local_valid_i,
    input logic [FP_W-1:0] local_value_i,
    input logic            local_near_i,

    // read of a local sum that a finished node left in its home row
    output logic                     fetch_valid_o,
    output fold_tag_t                fetch_tag_o,
    output logic      [MEMBER_W-1:0] fetch_home_o,
    input  logic                     fetch_taken_i,

    // adds of the top tree
    output logic            add_valid_o,
    output logic [FP_W-1:0] add_a_o,
    output logic [FP_W-1:0] add_b_o,
    output logic            add_right_o,
    output fold_fmt_e       add_fmt_o,
    input  logic            sum_valid_i,
    input  logic            sum_right_i,
    input  logic [FP_W-1:0] sum_i,

    // abort of a group
    input logic               cancel_valid_i,
    input logic [GROUP_W-1:0] cancel_group_i,

    // scheduler view
    output logic               cancel_hit_o,
    output logic               busy_o,
    output logic [GROUP_W-1:0] group_o,
    output fold_tag_t          tag_o,

    // finished episodes
    input  logic                         out_ready_i,
    output logic                         up_valid_o,
    output logic                         dj_valid_o,
    output fold_tag_t                    out_tag_o,
    output logic      [NUM_CHILDREN-1:0] out_children_o,
    output logic      [        FP_W-1:0] out_result_o,
    output fold_fmt_e                    out_fmt_o,
    output logic                         retire_up_o,
    output logic                         retire_dj_o,

    // completion not yet handed on, for the links' NULL hold
    output logic                    parent_hold_o,
    output logic [NUM_CHILDREN-1:0] child_hold_o
);

  typedef struct packed {
    fold_tag_t               tag;
    fold_fmt_e               fmt;
    logic                    root;
    logic                    send;
    logic [NUM_CHILDREN-1:0] children;
    logic [MEMBER_W-1:0]     home;
  } entry_t;

  // adds still to issue and operands still to come for ((L + C0) + (C1 + C2)) + C3
  typedef struct packed {
    logic local_wait;
    logic fetch;
    logic left_add;
    logic right_add;
    logic join_add;
    logic last_add;
    logic left_busy;
    logic right_busy;
  } plan_t;

  // The left value holds C0 or -0, then L + C0, the join and the result. The right value holds
  // C1 + C2, or the one of them present.
  logic              valid_q;
  entry_t            entry_q;
  plan_t             plan_q;
  logic   [FP_W-1:0] left_q;
  logic   [FP_W-1:0] right_q;
  logic   [FP_W-1:0] c3_q;

  // A lone value passes up without an add, so a NaN is made canonical here, and a narrow value
  // loses the upper bits it arrived with. The adder ignores those bits, so they are cleared
  // only here.
  function automatic logic [FP_W-1:0] canonical(fold_fmt_e fmt, logic [FP_W-1:0] value);
    logic [HALF_W-1:0] half;
    half = value[HALF_W-1:0];
    unique case (fmt)
      FOLD_BF16: canonical = FP_W'(((&half[14:7]) && (|half[6:0])) ? BF16_QNAN : half);
      FOLD_F16: canonical = FP_W'(((&half[14:10]) && (|half[9:0])) ? F16_QNAN : half);
      default: canonical = ((&value[30:23]) && (|value[22:0])) ? FP_QNAN : value;
    endcase
  endfunction

  function automatic logic [FP_W-1:0] neg_zero(fold_fmt_e fmt);
    neg_zero = (fmt == FOLD_F32) ? FP_NEG_ZERO : FP_W'(HALF_NEG_ZERO);
  endfunction

  // new entry
  entry_t                    alloc_entry;
  plan_t                     alloc_plan;
  logic   [NUM_CHILDREN-1:0] child;
  logic                      member_any;

  assign alloc_entry.tag = {alloc_job_i.group, alloc_job_i.epoch, alloc_job_i.sense};
  assign alloc_entry.fmt = alloc_job_i.fmt;
  assign alloc_entry.root = alloc_job_i.root;
  assign alloc_entry.send = alloc_job_i.send;
  assign alloc_entry.children = alloc_job_i.child_mask;
  assign alloc_entry.home = alloc_home_i;

  always_comb begin
    child = alloc_job_i.child_mask;
    member_any = |alloc_job_i.member_mask;
    alloc_plan = '0;
    alloc_plan.local_wait = member_any;
    // a completion that counts a member finishes its local sum later, so its row holds no sum yet
    alloc_plan.fetch = member_any && !alloc_job_i.count;
    alloc_plan.left_add = member_any && child[0];
    alloc_plan.right_add = child[1] && child[2];
    alloc_plan.join_add = child[1] || child[2];
    alloc_plan.last_add = child[3];
  end

  // entry as it stands this cycle, with a new entry and a returning sum
  logic  valid;
  plan_t plan;

  assign valid = valid_q || alloc_valid_i;

  always_comb begin
    plan = valid_q ? plan_q : alloc_plan;
    if (sum_valid_i) begin
      if (sum_right_i) begin
        plan.right_busy = 1'b0;
      end else begin
        plan.left_busy = 1'b0;
      end
    end
  end

  // a sum can be used in the cycle it leaves the adder
  logic [FP_W-1:0] left;
  logic [FP_W-1:0] right;

  assign left = (sum_valid_i && !sum_right_i) ? sum_i : left_q;
  assign right = (sum_valid_i && sum_right_i) ? sum_i : right_q;

  // No node of an episode can finish its local sum in the cycle its completion arrives, because
  // the fetch then takes the decision, or the completion counts the last member itself.
  assign lookup_hit_o = valid_q && (entry_q.tag == lookup_tag_i);
  assign fetch_valid_o = valid && plan.fetch;
  assign fetch_tag_o = valid_q ? entry_q.tag : alloc_entry.tag;
  assign fetch_home_o = valid_q ? entry_q.home : alloc_entry.home;
  assign busy_o = valid_q;
  assign group_o = entry_q.tag.group;
  assign tag_o = entry_q.tag;

  logic cancel_hit;
  assign cancel_hit   = cancel_valid_i && valid_q && (entry_q.tag.group == cancel_group_i);
  assign cancel_hit_o = cancel_hit;

  // Next add in tree order. C1 + C2 is issued from the job in the cycle the entry opens, and
  // L + C0 in the cycle the local sum comes. A top add always takes the adder.
  typedef enum logic [1:0] {
    ADD_LEFT  = 2'd0,
    ADD_RIGHT = 2'd1,
    ADD_JOIN  = 2'd2,
    ADD_LAST  = 2'd3
  } add_e;

  add_e add_kind;
  logic left_done;
  logic right_done;
  logic finished;

  assign left_done  = !plan.local_wait && !plan.left_busy;
  assign right_done = !plan.right_add && !plan.right_busy;

  always_comb begin
    add_valid_o = valid_q ? !cancel_hit : (alloc_valid_i && plan.right_add);
    add_kind = ADD_LEFT;
    if (local_valid_i && plan.left_add) begin
      add_kind = ADD_LEFT;
    end else if (plan.right_add) begin
      add_kind = ADD_RIGHT;
    end else if (plan.join_add && left_done && right_done) begin
      add_kind = ADD_JOIN;
    end else if (plan.last_add && !plan.join_add && left_done) begin
      add_kind = ADD_LAST;
    end else begin
      add_valid_o = 1'b0;
    end
    add_right_o = add_kind == ADD_RIGHT;
    add_fmt_o = valid_q ? entry_q.fmt : alloc_entry.fmt;

    // the adds are commutative, so one operand comes from the left or the right value
    if (add_kind == ADD_RIGHT) begin
      add_a_o = alloc_job_i.acc[DATA_W-1-:FP_W];
    end else begin
      add_a_o = left;
    end
    unique case (add_kind)
      ADD_LEFT:  add_b_o = local_value_i;
      ADD_RIGHT: add_b_o = alloc_job_i.park[FP_W-1:0];
      ADD_JOIN:  add_b_o = right;
      default:   add_b_o = c3_q;
    endcase
  end

  // output
  logic [FP_W-1:0] result;
  logic            out_valid;
  logic            out_drop;
  logic            out_fire;
  logic            free_now;

  assign finished = valid_q && left_done && !plan.join_add && !plan.last_add;
  assign result = canonical(entry_q.fmt, left);

  // an ARRIVE whose parent link was down at completion is dropped, as the engine drops its own
  assign out_valid = finished && !cancel_hit;
  assign out_drop = !entry_q.root && !entry_q.send;
  assign out_fire = out_valid && (out_ready_i || out_drop);
  assign up_valid_o = out_valid && !entry_q.root && !out_drop;
  assign dj_valid_o = out_valid && entry_q.root;
  assign free_now = cancel_hit || out_fire;

  // an entry that leaves, sent or cancelled, hands its output reservation back
  assign retire_up_o = free_now && !entry_q.root && entry_q.send;
  assign retire_dj_o = free_now && entry_q.root;

  assign out_tag_o = entry_q.tag;
  assign out_children_o = entry_q.children;
  assign out_result_o = result;
  assign out_fmt_o = entry_q.fmt;

  // entry state
  logic take;
  assign take = add_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      plan_q  <= '0;
    end else begin
      plan_t p;
      p = plan;
      if (fetch_taken_i) begin
        p.fetch = 1'b0;
      end
      if (local_valid_i) begin
        p.local_wait = 1'b0;
        p.fetch = 1'b0;
      end
      if (take) begin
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
      plan_q  <= p;
      valid_q <= valid && !free_now;
    end
  end

  // entry data, on gated clocks because the registers load rarely
  logic open_clk;
  logic left_clk;
  logic right_clk;
  logic left_load;
  logic right_load;

  assign left_load = !valid_q || (local_valid_i && !plan_q.left_add) ||
      (sum_valid_i && !sum_right_i);
  assign right_load = !valid_q || (sum_valid_i && sum_right_i);

  ddb_clock_gate u_open_gate (
      .clk_i    (clk_i),
      .en_i     (!valid_q),
      .test_en_i(1'b0),
      .clk_o    (open_clk)
  );

  ddb_clock_gate u_left_gate (
      .clk_i    (clk_i),
      .en_i     (left_load),
      .test_en_i(1'b0),
      .clk_o    (left_clk)
  );

  ddb_clock_gate u_right_gate (
      .clk_i    (clk_i),
      .en_i     (right_load),
      .test_en_i(1'b0),
      .clk_o    (right_clk)
  );

  always_ff @(posedge open_clk) begin
    entry_q <= alloc_entry;
    c3_q <= alloc_job_i.park[DATA_W-1-:FP_W];
  end

  always_ff @(posedge left_clk) begin
    if (!valid_q) begin
      left_q <= child[0] ? alloc_job_i.acc[FP_W-1:0] : neg_zero(alloc_entry.fmt);
    end else if (local_valid_i) begin
      left_q <= local_value_i;
    end else begin
      left_q <= sum_i;
    end
  end

  always_ff @(posedge right_clk) begin
    if (!valid_q) begin
      right_q <= child[1] ? alloc_job_i.acc[DATA_W-1-:FP_W] : alloc_job_i.park[FP_W-1:0];
    end else begin
      right_q <= sum_i;
    end
  end

  // NULL hold, only once the rest of the fold is a fixed run of steps: the top-tree adds after
  // the local sum, a fetch of the local sum, or the last member add and its delivery
  logic near;

  assign near = valid_q && (!plan_q.local_wait || plan_q.fetch || local_near_i);
  assign parent_hold_o = near && !entry_q.root && entry_q.send;
  assign child_hold_o = (near && entry_q.root) ? entry_q.children : '0;

  // checks
  logic unused_top;
  assign unused_top = ^{alloc_job_i.count, alloc_job_i.complete, alloc_job_i.member,
                        alloc_job_i.operand};

  `DDB_ASSERT(a_alloc_room, alloc_valid_i |-> !valid_q)
  `DDB_ASSERT(a_alloc_no_cancel, !(alloc_valid_i && cancel_valid_i))
  `DDB_ASSERT(a_local_once, local_valid_i |-> valid_q && plan_q.local_wait)
  `DDB_ASSERT(a_local_add, local_valid_i && plan_q.left_add |-> add_valid_o)
  `DDB_ASSERT(a_right_at_open, !(valid_q && plan_q.right_add))
  `DDB_ASSERT(a_sum_busy,
              sum_valid_i |-> valid_q && (sum_right_i ? plan_q.right_busy : plan_q.left_busy))
  `DDB_ASSERT(a_sum_no_local, !(sum_valid_i && !sum_right_i && local_valid_i))
  `DDB_ASSERT(a_fetch_entry, fetch_taken_i |-> fetch_valid_o)
  `DDB_ASSERT(a_out_one, !(up_valid_o && dj_valid_o))
  `DDB_ASSERT(a_up_hold, up_valid_o && !out_ready_i |=> up_valid_o || $past(cancel_valid_i))
  `DDB_ASSERT(a_dj_hold, dj_valid_o && !out_ready_i |=> dj_valid_o || $past(cancel_valid_i))
  // the hold is up while the sum is offered, and the top tree alone never outlasts it
  `DDB_ASSERT(a_up_offer_held, up_valid_o |-> parent_hold_o)
  `DDB_ASSERT(a_dj_offer_held, dj_valid_o |-> child_hold_o == entry_q.children)
  `DDB_ASSERT(a_top_held, valid_q && !plan_q.local_wait && !entry_q.root && entry_q.send |-> parent_hold_o)
  `DDB_ASSERT(a_narrow_result,
              out_valid && (entry_q.fmt != FOLD_F32) |-> result[FP_W-1:HALF_W] == '0)
  `DDB_COVER(c_narrow_lone_nan,
             out_valid && (entry_q.fmt != FOLD_F32) && (result[HALF_W-1:0] != left[HALF_W-1:0]))
  `DDB_ASSERT_KNOWN(a_known_valid, {up_valid_o, dj_valid_o, add_valid_o})

endmodule
