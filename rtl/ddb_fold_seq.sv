`include "ddb_assert.svh"

module ddb_fold_seq
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // fold jobs from the engine
    input logic      job_valid_i,
    input fold_job_t job_i,

    // abort of a group, and members released or aborted
    input logic                   cancel_valid_i,
    input logic [    GROUP_W-1:0] cancel_group_i,
    input logic                   clear_valid_i,
    input logic [NUM_MEMBERS-1:0] clear_members_i,

    // fold rows of the result and fold table
    output logic                fold_rd_valid_o,
    input  logic                fold_rd_ready_i,
    output logic [MEMBER_W-1:0] fold_rd_member_o,
    output logic                fold_wr_valid_o,
    input  logic                fold_wr_ready_i,
    output logic [MEMBER_W-1:0] fold_wr_member_o,
    output logic [  DATA_W-1:0] fold_wr_data_o,
    input  logic [  DATA_W-1:0] rd_data_i,

    // scheduler view
    output logic [FOLD_ITEM_FREE_W-1:0]              item_free_o,
    output logic [FOLD_DONE_FREE_W-1:0]              done_free_o,
    output logic [       FOLD_DONE-1:0]              done_busy_o,
    output logic [       FOLD_DONE-1:0][GROUP_W-1:0] done_group_o,

    // work held for a group, for the release fan-out and the quiesce drain
    input  logic [GROUP_W-1:0] abort_group_i,
    output logic               abort_busy_o,
    input  logic [GROUP_W-1:0] drain_group_i,
    output logic               drain_busy_o,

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

  localparam int unsigned LEVELS = FOLD_LEVELS;
  localparam int unsigned LEVEL_W = FOLD_LEVEL_W;
  localparam logic [LEVEL_W-1:0] LEVEL_DONE = LEVEL_W'(LEVELS);
  localparam int unsigned ITEM_SLOT_W = $clog2(FOLD_ITEMS);

  typedef enum logic [2:0] {
    STEP_NONE    = 3'd0,
    STEP_CHECK   = 3'd1,
    STEP_CLAIM   = 3'd2,
    STEP_DELIVER = 3'd3,
    STEP_FETCH   = 3'd4
  } step_e;

  typedef struct packed {
    logic                pending;
    logic [MEMBER_W-1:0] row;
    fold_item_t          item;
  } step_t;

  // an add in flight: a member node, whose slot travels beside it, or a top-tree add
  typedef struct packed {
    logic member;
    logic top;
    logic right;
  } flight_t;

  // An item's level is the level at which its node meets its sibling: the first level at or
  // above the node's own whose sibling subtree holds a member, or LEVEL_DONE.
  function automatic logic [LEVEL_W-1:0] target(logic [LEVELS-1:0] present,
                                                logic [LEVEL_W-1:0] level);
    target = LEVEL_DONE;
    for (int j = LEVELS - 1; j >= 0; j--) begin
      if (present[j] && (LEVEL_W'(j) >= level)) begin
        target = LEVEL_W'(j);
      end
    end
  endfunction

  // Lowest member of the sibling subtree at a level. The home of a node shares the bits above
  // its level with every member inside it.
  function automatic logic [MEMBER_W-1:0] sibling(
      logic [MEMBER_W-1:0] home, logic [FOLD_REPS_W-1:0] reps, logic [LEVEL_W-1:0] level);
    sibling = home;
    for (int j = 0; j < LEVELS; j++) begin
      if (LEVEL_W'(j) == level) begin
        sibling[j] = !home[j];
        for (int b = 0; b < j; b++) begin
          sibling[b] = reps[j*(j-1)/2+b];
        end
      end
    end
  endfunction

  function automatic logic cancelled(logic [GROUP_W-1:0] group);
    cancelled = cancel_valid_i && (group == cancel_group_i);
  endfunction

  // sibling path of a counted member: each level halves the block that holds the member
  fold_item_t                job_item;
  logic       [MEMBER_W-1:0] job_home;
  logic       [  LEVELS-1:0] path_present;

  always_comb begin
    logic [NUM_MEMBERS-1:0] block;
    block = job_i.member_mask;
    job_item = '0;
    for (int j = LEVELS - 1; j >= 0; j--) begin
      logic [NUM_MEMBERS-1:0] low_half;
      logic [NUM_MEMBERS-1:0] high_half;
      logic [NUM_MEMBERS-1:0] other;
      low_half = block & ((NUM_MEMBERS'(1) << (1 << j)) - 1'b1);
      high_half = block >> (1 << j);
      other = job_i.member[j] ? low_half : high_half;
      block = job_i.member[j] ? high_half : low_half;
      path_present[j] = |other;
      for (int i = (1 << j) - 1; i >= 0; i--) begin
        if (other[i]) begin
          for (int b = 0; b < j; b++) begin
            job_item.reps[j*(j-1)/2+b] = i[b];
          end
        end
      end
    end
    job_item.tag = {job_i.group, job_i.epoch, job_i.sense};
    job_item.present = path_present;
    job_item.level = target(path_present, '0);
    job_item.home = job_i.member;
    job_item.fmt = job_i.fmt;
    job_item.value = job_i.operand;

    job_home = '0;
    for (int i = NUM_MEMBERS - 1; i >= 0; i--) begin
      if (job_i.member_mask[i]) job_home = MEMBER_W'(i);
    end
  end

  // state
  logic       [NUM_MEMBERS-1:0] row_valid;
  logic       [ FOLD_ITEMS-1:0] slot_used_q;
  logic       [ FOLD_ITEMS-1:0] slot_wait_q;
  fold_item_t [ FOLD_ITEMS-1:0] slot_q;
  step_t                        step_q;
  step_t                        step_d;
  step_e                        step_kind_q;
  step_e                        step_kind_d;
  logic       [ITEM_SLOT_W-1:0] step_slot_q;
  flight_t                      flight1_q;
  flight_t                      flight1_d;
  flight_t                      flight2_q;
  logic       [ITEM_SLOT_W-1:0] flight1_slot_q;
  logic       [ITEM_SLOT_W-1:0] flight2_slot_q;

  // completion entry
  logic                         lookup_hit;
  fold_tag_t                    lookup_tag;
  logic                         local_valid;
  logic       [       FP_W-1:0] local_value;
  logic                         fetch_valid;
  fold_tag_t                    fetch_tag;
  logic       [   MEMBER_W-1:0] fetch_home;
  logic                         fetch_taken;
  logic                         top_valid;
  logic       [       FP_W-1:0] top_a;
  logic       [       FP_W-1:0] top_b;
  logic                         top_right;
  fold_fmt_e                    top_fmt;
  logic       [    GROUP_W-1:0] group_q;
  fold_tag_t                    entry_tag;
  logic                         entry_cancel;
  logic                         local_near;

  // adder
  logic                         add_valid;
  fold_fmt_e                    add_fmt;
  logic       [       FP_W-1:0] add_a;
  logic       [       FP_W-1:0] add_b;
  logic                         sum_valid;
  logic       [       FP_W-1:0] sum;
  logic                         sum_tag;

  ddb_fp32_add #(
      .TAG_W(1)
  ) u_add (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (add_valid),
      .fmt_i      (add_fmt),
      .a_i        (add_a),
      .b_i        (add_b),
      .tag_i      (1'b0),
      .out_valid_o(sum_valid),
      .sum_o      (sum),
      .tag_o      (sum_tag)
  );

  // check stage, on the row read in the previous cycle
  fold_row_t            row_data;
  logic                 step_live;
  logic      [FP_W-1:0] own_value;
  logic                 node_ok;
  logic                 own_right;
  logic                 node_add;
  logic                 check_add;
  logic                 check_claim;
  logic                 fetch_done;
  logic                 consume;
  logic                 step_ends;
  logic                 step_retry;

  assign row_data = rd_data_i;

  assign step_live = (step_kind_q != STEP_NONE) && !cancelled(step_q.item.tag.group);
  assign own_value = step_q.pending ? sum : slot_q[step_slot_q].value;
  // the row must hold exactly the sibling node of this episode (DR-24)
  assign node_ok = (row_data.tag == step_q.item.tag) && (row_data.level == step_q.item.level);
  assign own_right = ((step_q.item.home >> step_q.item.level) & MEMBER_W'(1)) != '0;
  assign node_add = step_live && (step_kind_q == STEP_CHECK) && node_ok;
  assign check_add = node_add && !top_valid;
  assign check_claim = step_live && ((step_kind_q == STEP_CLAIM) ||
                                     ((step_kind_q == STEP_CHECK) && !node_ok));
  assign fetch_done = step_live && (step_kind_q == STEP_FETCH) && node_ok;
  assign consume = check_add || fetch_done;
  assign step_retry = (check_claim && !fold_wr_ready_i) || (node_add && top_valid);
  assign step_ends = (check_claim && fold_wr_ready_i) || (step_live && (step_kind_q == STEP_DELIVER));

  assign local_valid = fetch_done || (step_live && (step_kind_q == STEP_DELIVER));
  assign local_value = fetch_done ? row_data.value : own_value;

  // A top add takes the adder from a member add, which goes back to its slot and is decided
  // again, so that the completion entry never waits for the adder. Every add carries the format of
  // its own group, so adds of different formats follow each other through the adder.
  always_comb begin
    add_valid = check_add || top_valid;
    // the sum rounds once and is commutative, so the halves need no order at the adder input
    if (check_add) begin
      add_fmt = slot_q[step_slot_q].fmt;
      add_a = own_value;
      add_b = row_data.value;
    end else begin
      add_fmt = top_fmt;
      add_a = top_a;
      add_b = top_b;
    end
  end

  // Decision: the local sum read first, then the node in the adder, then the waiting node nearest
  // the root. Both finish work items and free their slots for the arrivals, which in a burst wait
  // for a slot longer than any node waits for the decision.
  logic                         job_item_valid;
  logic                         chain_valid;
  logic       [ITEM_SLOT_W-1:0] slot_pick;
  logic                         pick_valid;
  logic                         pick_fetch;
  logic                         pick_chain;
  logic                         pick_slot;
  fold_item_t                   pick;
  logic       [   MEMBER_W-1:0] pick_row;
  logic                         pick_done;
  logic                         row_live;
  logic                         need_read;
  logic                         decide_go;
  logic                         fetch_read;

  assign job_item_valid = job_valid_i && job_i.count;
  assign chain_valid = flight1_q.member && !cancelled(slot_q[flight1_slot_q].tag.group);

  // highest level among the waiting slots
  logic [ITEM_SLOT_W-1:0] wait_pick;
  logic wait_found;
  logic wait_first;

  always_comb begin
    wait_found = 1'b0;
    wait_pick  = '0;
    for (int i = FOLD_ITEMS - 1; i >= 0; i--) begin
      if (slot_wait_q[i] && !cancelled(
              slot_q[i].tag.group
          ) && (!wait_found || (slot_q[i].level >= slot_q[wait_pick].level))) begin
        wait_found = 1'b1;
        wait_pick  = ITEM_SLOT_W'(i);
      end
    end
  end

  assign wait_first = wait_found && !chain_valid;
  assign slot_pick = wait_first ? wait_pick : flight1_slot_q;
  assign pick_slot = wait_found || chain_valid;

  assign pick_fetch = fetch_valid && !entry_cancel;
  assign pick_chain = !pick_fetch && chain_valid && (slot_pick == flight1_slot_q);
  assign pick_valid = pick_fetch || pick_slot;
  assign pick = slot_q[slot_pick];

  // the local sum sits at level LEVEL_DONE of the group's home row
  assign pick_done = pick_fetch || (pick.level == LEVEL_DONE);
  assign pick_row = pick_fetch ? fetch_home : (pick.level == LEVEL_DONE) ? pick.home : sibling(
      pick.home, pick.reps, pick.level
  );

  // a claim in the check stage is seen here in the same cycle
  logic claim_set;
  logic [MEMBER_W-1:0] claim_row;

  assign claim_set = check_claim && fold_wr_ready_i;
  assign claim_row = step_q.item.home;
  assign row_live = row_valid[pick_row] || (claim_set && (claim_row == pick_row));

  assign lookup_tag = pick.tag;
  assign need_read = (pick_fetch || !pick_done) && row_live;

  assign decide_go = pick_valid && (!need_read || fold_rd_ready_i);

  assign fold_rd_valid_o = pick_valid && need_read;
  assign fold_rd_member_o = pick_row;
  assign fetch_taken = pick_fetch && decide_go;
  assign fetch_read = pick_fetch && need_read;

  always_comb begin
    step_d = '0;
    step_kind_d = STEP_NONE;
    step_d.item = pick;
    step_d.row = pick_row;
    step_d.pending = pick_chain;
    if (pick_fetch) begin
      step_d.item.tag   = fetch_tag;
      step_d.item.level = LEVEL_DONE;
    end
    if (decide_go) begin
      if (pick_fetch) begin
        step_kind_d = need_read ? STEP_FETCH : STEP_NONE;
      end else if (pick_done) begin
        step_kind_d = lookup_hit ? STEP_DELIVER : STEP_CLAIM;
      end else begin
        step_kind_d = need_read ? STEP_CHECK : STEP_CLAIM;
      end
    end
  end

  // adder flight
  logic [ LEVEL_W-1:0] merged_level;
  logic [MEMBER_W-1:0] merged_home;

  assign merged_level = target(step_q.item.present, step_q.item.level + 1'b1);
  assign merged_home  = own_right ? step_q.row : step_q.item.home;

  always_comb begin
    flight1_d = '0;
    if (check_add) begin
      flight1_d.member = 1'b1;
    end else if (top_valid) begin
      flight1_d.top   = 1'b1;
      flight1_d.right = top_right;
    end
  end

  // Slots. A work item keeps its slot from its job to its last claim or delivery. An add moves
  // the slot to the merged node, and a sum that the decision passed over is written back.
  logic [ITEM_SLOT_W-1:0] job_slot;
  logic [FOLD_ITEMS-1:0] slot_new;
  logic [FOLD_ITEMS-1:0] slot_merge;
  logic [FOLD_ITEMS-1:0] slot_sum;
  logic [FOLD_ITEMS-1:0] slot_free;
  logic [FOLD_ITEMS-1:0] slot_taken;
  logic [FOLD_ITEMS-1:0] slot_retry;
  logic sum_back;

  assign sum_back = flight2_q.member && !cancelled(slot_q[flight2_slot_q].tag.group);

  always_comb begin
    job_slot = '0;
    for (int i = FOLD_ITEMS - 1; i >= 0; i--) begin
      if (!slot_used_q[i]) job_slot = ITEM_SLOT_W'(i);
    end
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      slot_new[i] = job_item_valid && (job_slot == ITEM_SLOT_W'(i));
      slot_merge[i] = check_add && (step_slot_q == ITEM_SLOT_W'(i));
      slot_retry[i] = step_retry && (step_slot_q == ITEM_SLOT_W'(i));
      slot_sum[i] = (sum_back && (flight2_slot_q == ITEM_SLOT_W'(i))) ||
          (slot_retry[i] && step_q.pending);
      slot_taken[i] = decide_go && !pick_fetch && (slot_pick == ITEM_SLOT_W'(i));
      slot_free[i] = (step_ends && (step_slot_q == ITEM_SLOT_W'(i))) ||
          (slot_used_q[i] && cancelled(slot_q[i].tag.group));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
      slot_wait_q <= '0;
    end else begin
      slot_used_q <= (slot_used_q & ~slot_free) | slot_new;
      slot_wait_q <= ((slot_wait_q & ~slot_taken) | slot_new | slot_sum | slot_retry) & ~slot_free;
    end
  end

  for (genvar i = 0; i < FOLD_ITEMS; i++) begin : g_slot
    logic item_clk;
    logic node_clk;
    logic value_clk;

    ddb_clock_gate u_item_gate (
        .clk_i    (clk_i),
        .en_i     (slot_new[i]),
        .test_en_i(1'b0),
        .clk_o    (item_clk)
    );

    ddb_clock_gate u_node_gate (
        .clk_i    (clk_i),
        .en_i     (slot_new[i] || slot_merge[i]),
        .test_en_i(1'b0),
        .clk_o    (node_clk)
    );

    ddb_clock_gate u_value_gate (
        .clk_i    (clk_i),
        .en_i     (slot_new[i] || slot_sum[i]),
        .test_en_i(1'b0),
        .clk_o    (value_clk)
    );

    fold_tag_t                   tag_q;
    logic      [     LEVELS-1:0] present_q;
    logic      [FOLD_REPS_W-1:0] reps_q;
    fold_fmt_e                   fmt_q;
    logic      [    LEVEL_W-1:0] level_q;
    logic      [   MEMBER_W-1:0] home_q;
    logic      [       FP_W-1:0] value_q;

    always_ff @(posedge item_clk) begin
      tag_q <= job_item.tag;
      present_q <= job_item.present;
      reps_q <= job_item.reps;
      fmt_q <= job_item.fmt;
    end

    always_ff @(posedge node_clk) begin
      level_q <= slot_new[i] ? job_item.level : merged_level;
      home_q  <= slot_new[i] ? job_item.home : merged_home;
    end

    always_ff @(posedge value_clk) begin
      value_q <= slot_new[i] ? job_item.value : sum;
    end

    assign slot_q[i].tag = tag_q;
    assign slot_q[i].present = present_q;
    assign slot_q[i].reps = reps_q;
    assign slot_q[i].fmt = fmt_q;
    assign slot_q[i].level = level_q;
    assign slot_q[i].home = home_q;
    assign slot_q[i].value = value_q;
  end

  // Row writes. A claim that the table refuses goes back to its slot and is decided again, and
  // its row stays invalid, so a sibling decided meanwhile claims its own row or waits.
  always_comb begin
    fold_row_t row;
    row = '0;
    row.tag = step_q.item.tag;
    row.level = step_q.item.level;
    row.value = own_value;
    fold_wr_valid_o = check_claim;
    fold_wr_member_o = claim_row;
    fold_wr_data_o = row;
  end

  // valid bit per row: set by a claim, cleared by use and by the release or abort of the member
  logic [NUM_MEMBERS-1:0] row_set;
  logic [NUM_MEMBERS-1:0] row_clear;
  logic [MEMBER_W-1:0]    step_row;

  assign step_row = claim_set ? claim_row : step_q.row;

  always_comb begin
    for (int r = 0; r < NUM_MEMBERS; r++) begin
      row_set[r] = claim_set && (step_row == MEMBER_W'(r));
      row_clear[r] = (clear_valid_i && clear_members_i[r]) ||
          (consume && (step_row == MEMBER_W'(r)));
    end
  end

  for (genvar r = 0; r < NUM_MEMBERS; r++) begin : g_row
    logic row_clk;

    // The gate is open during reset, so that the reset reaches the valid bit in simulation,
    // where the reset branch only runs on a clock edge if rst_ni was low from the start.
    ddb_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (row_set[r] || row_clear[r] || !rst_ni),
        .test_en_i(1'b0),
        .clk_o    (row_clk)
    );

    logic valid_q;

    always_ff @(posedge row_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= row_set[r];
      end
    end

    assign row_valid[r] = valid_q;
  end

  // The open entry's local sum is near from the issue of its last member add until delivery at
  // LEVEL_DONE, and in the cycle a fetch finds it in the home row.
  logic final_add;
  logic [FOLD_ITEMS-1:0] done_slot;

  assign final_add = check_add && (merged_level == LEVEL_DONE) && (step_q.item.tag == entry_tag);

  always_comb begin
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      done_slot[i] = slot_used_q[i] && (slot_q[i].level == LEVEL_DONE) &&
          (slot_q[i].tag == entry_tag);
    end
  end

  assign local_near = final_add || (done_slot != '0) || fetch_done;

  // pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_kind_q <= STEP_NONE;
      flight1_q   <= '0;
      flight2_q   <= '0;
    end else begin
      step_kind_q <= step_kind_d;
      flight1_q <= flight1_d;
      flight2_q <= flight1_q;
      flight2_q.member <= chain_valid && !(decide_go && pick_chain);
      flight2_q.top <= flight1_q.top && !entry_cancel;
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= step_d;
    step_slot_q <= slot_pick;
    flight1_slot_q <= step_slot_q;
    flight2_slot_q <= flight1_slot_q;
  end

  ddb_fold_top u_top (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (job_valid_i && job_i.complete),
      .alloc_job_i   (job_i),
      .alloc_home_i  (job_home),
      .lookup_tag_i  (lookup_tag),
      .lookup_hit_o  (lookup_hit),
      .local_valid_i (local_valid),
      .local_value_i (local_value),
      .local_near_i  (local_near),
      .fetch_valid_o (fetch_valid),
      .fetch_tag_o   (fetch_tag),
      .fetch_home_o  (fetch_home),
      .fetch_taken_i (fetch_taken),
      .add_valid_o   (top_valid),
      .add_a_o       (top_a),
      .add_b_o       (top_b),
      .add_right_o   (top_right),
      .add_fmt_o     (top_fmt),
      .sum_valid_i   (flight2_q.top && !entry_cancel),
      .sum_right_i   (flight2_q.right),
      .sum_i         (sum),
      .cancel_valid_i(cancel_valid_i),
      .cancel_group_i(cancel_group_i),
      .cancel_hit_o  (entry_cancel),
      .busy_o        (done_busy_o[0]),
      .group_o       (group_q),
      .tag_o         (entry_tag),
      .out_ready_i   (out_ready_i),
      .up_valid_o    (up_valid_o),
      .dj_valid_o    (dj_valid_o),
      .out_tag_o     (out_tag_o),
      .out_children_o(out_children_o),
      .out_result_o  (out_result_o),
      .out_fmt_o     (out_fmt_o),
      .retire_up_o   (retire_up_o),
      .retire_dj_o   (retire_dj_o),
      .parent_hold_o (parent_hold_o),
      .child_hold_o  (child_hold_o)
  );

  assign done_group_o[0] = group_q;
  assign done_free_o = FOLD_DONE_FREE_W'(!done_busy_o[0]);

  // items held, for the scheduler's reservation
  logic [FOLD_ITEM_FREE_W-1:0] held;

  always_comb begin
    held = '0;
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      held = held + FOLD_ITEM_FREE_W'(slot_used_q[i]);
    end
  end

  assign item_free_o = FOLD_ITEM_FREE_W'(FOLD_ITEMS) - held;

  // work of a group anywhere in the sequencer
  function automatic logic holds(logic [GROUP_W-1:0] group);
    holds = (job_valid_i && (job_i.group == group)) || (done_busy_o[0] && (group_q == group));
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      holds = holds || (slot_used_q[i] && (slot_q[i].tag.group == group));
    end
  endfunction

  assign abort_busy_o = holds(abort_group_i);
  assign drain_busy_o = holds(drain_group_i);

  // checks
  logic unused_seq;
  assign unused_seq = ^{sum_tag, row_data.unused, step_q.item.reps, step_q.item.fmt,
                        step_q.item.value};

  `DDB_ASSERT(a_job_member, job_valid_i && job_i.count |-> job_i.member_mask[job_i.member])
  `DDB_ASSERT(a_job_format, job_valid_i |-> job_i.fmt != FOLD_NONE)
  `DDB_ASSERT(a_job_cancel, !(job_valid_i && cancel_valid_i))
  `DDB_ASSERT(a_job_room, job_valid_i && job_i.count |-> held < FOLD_ITEM_FREE_W'(FOLD_ITEMS))
  `DDB_ASSERT(a_slot_room, job_item_valid |-> !(&slot_used_q))
  `DDB_ASSERT(a_slot_wait_used, (slot_wait_q & ~slot_used_q) == '0)
  `DDB_ASSERT(a_slot_step, step_live && (step_kind_q != STEP_FETCH) |-> slot_used_q[step_slot_q])
  `DDB_ASSERT(a_step_pending_sum, (step_kind_q != STEP_NONE) && step_q.pending |-> sum_valid)
  `DDB_ASSERT(a_spill_sum, flight2_q.member || flight2_q.top |-> sum_valid)
  `DDB_ASSERT(a_sum_slot_idle, sum_back |-> !slot_wait_q[flight2_slot_q])
  `DDB_ASSERT(a_fetch_tag, fetch_done |-> row_data.tag.group == step_q.item.tag.group)
  // a release or an abort clears the row of a member at the latest when it is counted again
  `DDB_ASSERT(
      a_arrival_row_free,
      job_item_valid |-> !row_valid[job_i.member] || (clear_valid_i && clear_members_i[job_i.member]))
  `DDB_ASSERT(a_claim_free_row, claim_set |-> !row_valid[claim_row] || row_clear[claim_row])
  `DDB_ASSERT(
      a_done_at_open,
      job_valid_i && job_i.complete && pick_slot && !pick_fetch && pick_done |-> pick.tag != {job_i.group, job_i.epoch, job_i.sense})
  // a local sum reaches the entry of its own episode, so of its own format
  `DDB_ASSERT(a_local_format,
              step_live && (step_kind_q == STEP_DELIVER) |-> slot_q[step_slot_q].fmt == out_fmt_o)
  `DDB_COVER(c_fetch_refused, fetch_read && !fold_rd_ready_i)
  `DDB_COVER(c_narrow_add, add_valid && (add_fmt inside {FOLD_BF16, FOLD_F16}))
  `DDB_COVER(c_formats_in_flight, add_valid && $past(add_valid) && (add_fmt != $past(add_fmt)))
  `DDB_ASSERT_KNOWN(a_known_ports, {fold_rd_valid_o, fold_wr_valid_o, up_valid_o, dj_valid_o})

endmodule
