`include "ddb_assert.svh"

module ddb_fold_seq
  import ddb_pkg::*;
#(
    localparam int unsigned DONE_W = (FOLD_DONE > 1) ? $clog2(FOLD_DONE) : 1
) (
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
    input  logic      out_ready_i,
    output logic      up_valid_o,
    output msg_t      up_msg_o,
    output logic      dj_valid_o,
    output down_job_t dj_o,
    output logic      retire_up_o,
    output logic      retire_dj_o
);

  localparam int unsigned LEVELS = FOLD_LEVELS;
  localparam int unsigned LEVEL_W = FOLD_LEVEL_W;
  localparam logic [LEVEL_W-1:0] LEVEL_DONE = LEVEL_W'(LEVELS);
  // low bits of the level beside each valid bit, the row itself holds the whole level
  localparam int unsigned HINT_W = 2;
  localparam int unsigned WRITES = 4;
  localparam int unsigned WRITE_COUNT_W = 3;
  // candidates for the decision: the node in the adder, the node leaving it, the queue, the new job
  localparam int unsigned CAND_CHAIN = 0;
  localparam int unsigned CAND_SPILL = 1;
  localparam int unsigned CAND_POOL = 2;
  localparam int unsigned CAND_JOB = FOLD_ITEMS + 2;
  localparam int unsigned CANDS = FOLD_ITEMS + 3;
  localparam int unsigned CAND_W = $clog2(CANDS);

  typedef enum logic [1:0] {
    STEP_NONE    = 2'd0,
    STEP_CHECK   = 2'd1,
    STEP_FETCH   = 2'd2,
    STEP_DELIVER = 2'd3
  } step_e;

  typedef struct packed {
    step_e               kind;
    fold_item_t          item;
    logic                pending;
    logic [LEVEL_W-1:0]  level;
    logic [MEMBER_W-1:0] row;
    logic [DONE_W-1:0]   index;
  } step_t;

  typedef struct packed {
    logic [MEMBER_W-1:0] row;
    fold_tag_t           tag;
    logic [LEVEL_W-1:0]  level;
    logic [FP_W-1:0]     value;
  } write_t;

  typedef struct packed {
    logic               member;
    logic               top;
    fold_item_t         item;
    logic [DONE_W-1:0]  index;
    logic               right;
    logic [GROUP_W-1:0] group;
  } flight_t;

  // first level at or above the node's own whose sibling subtree holds a member
  function automatic logic [LEVEL_W-1:0] target(logic [LEVELS-1:0] present,
                                                logic [LEVEL_W-1:0] level);
    target = LEVEL_DONE;
    for (int j = LEVELS - 1; j >= 0; j--) begin
      if (present[j] && (LEVEL_W'(j) >= level)) begin
        target = LEVEL_W'(j);
      end
    end
  endfunction

  // lowest member of the sibling subtree at a level
  function automatic logic [MEMBER_W-1:0] sibling(
      logic [MEMBER_W-1:0] member, logic [FOLD_REPS_W-1:0] reps, logic [LEVEL_W-1:0] level);
    sibling = member;
    for (int j = 0; j < LEVELS; j++) begin
      if (LEVEL_W'(j) == level) begin
        sibling[j] = !member[j];
        for (int b = 0; b < j; b++) begin
          sibling[b] = reps[j*(j-1)/2+b];
        end
      end
    end
  endfunction

  // sibling path of a counted member, from the group's member mask
  logic       [    LEVELS:0][NUM_MEMBERS-1:0]               tree_any;
  logic       [    LEVELS:0][NUM_MEMBERS-1:0][MEMBER_W-1:0] tree_low;
  fold_item_t                                               job_item;
  logic       [MEMBER_W-1:0]                                job_home;

  always_comb begin
    tree_any = '0;
    tree_low = '0;
    for (int i = 0; i < NUM_MEMBERS; i++) begin
      tree_any[0][i] = job_i.member_mask[i];
      tree_low[0][i] = MEMBER_W'(i);
    end
    for (int j = 1; j <= LEVELS; j++) begin
      for (int i = 0; i < (NUM_MEMBERS >> j); i++) begin
        tree_any[j][i] = tree_any[j-1][2*i] || tree_any[j-1][2*i+1];
        tree_low[j][i] = tree_any[j-1][2*i] ? tree_low[j-1][2*i] : tree_low[j-1][2*i+1];
      end
    end

    job_item = '0;
    job_item.tag = {job_i.group, job_i.epoch, job_i.sense};
    job_item.member = job_i.member;
    job_item.level = '0;
    job_item.home = job_i.member;
    job_item.value = job_i.operand;
    for (int j = 0; j < LEVELS; j++) begin
      logic [MEMBER_W-1:0] block;
      logic [MEMBER_W-1:0] low;
      block = (job_i.member >> j) ^ MEMBER_W'(1);
      low = tree_low[j][block];
      job_item.present[j] = tree_any[j][block];
      for (int b = 0; b < j; b++) begin
        job_item.reps[j*(j-1)/2+b] = low[b];
      end
    end
    job_home = tree_low[LEVELS][0];
  end

  // state
  logic       [  NUM_MEMBERS-1:0]               row_valid;
  logic       [  NUM_MEMBERS-1:0][  HINT_W-1:0] row_hint;
  logic       [   FOLD_ITEMS-1:0]               pool_valid_q;
  fold_item_t [   FOLD_ITEMS-1:0]               pool_q;
  step_t                                        step_q;
  step_t                                        step_d;
  flight_t                                      flight1_q;
  flight_t                                      flight1_d;
  flight_t                                      flight2_q;
  logic       [       WRITES-1:0]               write_valid_q;
  logic       [       WRITES-1:0]               write_pending_q;
  logic       [       WRITES-1:0]               write_early_q;
  write_t     [       WRITES-1:0]               write_q;
  logic       [WRITE_COUNT_W-1:0]               write_count;
  logic       [       WRITES-1:0]               write_sel;
  logic                                         write_fire;

  // completions and the top tree
  fold_tag_t                                    lookup_tag;
  logic                                         lookup_hit;
  logic       [       DONE_W-1:0]               lookup_index;
  logic       [       DONE_W-1:0]               alloc_index;
  logic                                         local_valid;
  logic       [       DONE_W-1:0]               local_index;
  logic       [         FP_W-1:0]               local_value;
  logic       [    FOLD_DONE-1:0]               done_wait;
  logic       [    FOLD_DONE-1:0][MEMBER_W-1:0] done_home;
  logic                                         fetch_valid;
  logic       [       DONE_W-1:0]               fetch_index;
  logic                                         top_valid;
  logic       [         FP_W-1:0]               top_a;
  logic       [         FP_W-1:0]               top_b;
  logic                                         top_take;
  logic       [       DONE_W-1:0]               top_index;
  logic                                         top_right;
  logic                                         top_sum_valid;

  // adder
  logic                                         add_valid;
  logic       [         FP_W-1:0]               add_a;
  logic       [         FP_W-1:0]               add_b;
  logic                                         sum_valid;
  logic       [         FP_W-1:0]               sum;
  logic                                         sum_tag;

  ddb_fp32_add #(
      .TAG_W(1)
  ) u_add (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (add_valid),
      .a_i        (add_a),
      .b_i        (add_b),
      .tag_i      (1'b0),
      .out_valid_o(sum_valid),
      .sum_o      (sum),
      .tag_o      (sum_tag)
  );

  function automatic logic cancelled(logic [GROUP_W-1:0] group);
    cancelled = cancel_valid_i && (group == cancel_group_i);
  endfunction

  // check stage: the row read in the previous cycle, or a write still queued
  fold_row_t                row_data;
  logic                     step_live;
  logic      [    FP_W-1:0] own_value;
  logic                     node_ok;
  logic                     check_add;
  logic                     check_claim;
  logic                     fetch_done;
  logic      [MEMBER_W-1:0] merged_home;
  logic                     own_right;

  always_comb begin
    row_data = rd_data_i;
    for (int i = 0; i < WRITES; i++) begin
      if (write_valid_q[i] && (write_q[i].row == step_q.row)) begin
        row_data.tag   = write_q[i].tag;
        row_data.level = write_q[i].level;
        row_data.value = write_pending_q[i] ? sum : write_q[i].value;
      end
    end
  end

  assign step_live = (step_q.kind != STEP_NONE) && !cancelled(step_q.item.tag.group);
  assign own_value = step_q.pending ? sum : step_q.item.value;
  // the row must hold exactly the sibling node of this episode (DR-24)
  assign node_ok = (row_data.tag == step_q.item.tag) && (row_data.level == step_q.level);
  assign check_add = step_live && (step_q.kind == STEP_CHECK) && node_ok;
  assign check_claim = step_live && (step_q.kind == STEP_CHECK) && !node_ok;
  assign fetch_done = step_live && (step_q.kind == STEP_FETCH) && (row_data.level == LEVEL_DONE);
  // the node is the right half of its parent when the member's bit at that level is set
  assign own_right = ((step_q.item.member >> step_q.level) & MEMBER_W'(1)) != '0;
  assign merged_home = own_right ? step_q.row : step_q.item.home;

  // the merged node claims its row at once when its own sibling is not finished yet
  logic [ LEVEL_W-1:0] merged_level;
  logic [MEMBER_W-1:0] merged_row;
  logic                chain_claim;
  logic                stage_claim;
  logic [MEMBER_W-1:0] stage_row;
  logic [ LEVEL_W-1:0] stage_level;

  assign merged_level = target(step_q.item.present, step_q.level + 1'b1);
  assign merged_row = sibling(step_q.item.member, step_q.item.reps, merged_level);
  assign chain_claim = check_add && (merged_level != LEVEL_DONE) &&
      !(row_valid[merged_row] && (row_hint[merged_row] == merged_level[HINT_W-1:0]));
  assign stage_claim = check_claim || chain_claim;
  assign stage_row = check_claim ? step_q.item.home : merged_home;
  assign stage_level = check_claim ? step_q.level : merged_level;

  assign local_valid = fetch_done || (step_live && (step_q.kind == STEP_DELIVER));
  assign local_index = step_q.index;
  assign local_value = fetch_done ? row_data.value : own_value;

  // A top add that finds the adder taken stops new row checks for a cycle, so it waits at most
  // one cycle behind member adds.
  logic inhibit;

  assign top_take = top_valid && !check_add;
  assign inhibit  = top_valid && check_add;

  always_comb begin
    add_valid = check_add || top_take;
    if (check_add) begin
      add_a = own_right ? row_data.value : own_value;
      add_b = own_right ? own_value : row_data.value;
    end else begin
      add_a = top_a;
      add_b = top_b;
    end
  end

  // decision stage candidates
  logic       [ CANDS-1:0]              cand_valid;
  fold_item_t [ CANDS-1:0]              cand_item;
  logic       [ CANDS-1:0][LEVEL_W-1:0] cand_level;
  logic                                 cand_any;
  logic       [CAND_W-1:0]              cand_pick;
  logic                                 flight2_spill;

  always_comb begin
    cand_valid[CAND_CHAIN] = flight1_q.member && !cancelled(flight1_q.group);
    cand_item[CAND_CHAIN] = flight1_q.item;
    cand_valid[CAND_SPILL] = flight2_spill;
    cand_item[CAND_SPILL] = flight2_q.item;
    cand_item[CAND_SPILL].value = sum;
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      cand_valid[CAND_POOL+i] = pool_valid_q[i] && !cancelled(pool_q[i].tag.group);
      cand_item[CAND_POOL+i]  = pool_q[i];
    end
    cand_valid[CAND_JOB] = job_valid_i && job_i.count;
    cand_item[CAND_JOB]  = job_item;
    for (int c = 0; c < CANDS; c++) begin
      cand_level[c] = target(cand_item[c].present, cand_item[c].level);
    end
  end

  // lowest level first, then the adder's node, the queue and the new job in that order
  always_comb begin
    cand_any  = 1'b0;
    cand_pick = '0;
    for (int c = CANDS - 1; c >= 0; c--) begin
      if (cand_valid[c] && (!cand_any || (cand_level[c] <= cand_level[cand_pick]))) begin
        cand_any  = 1'b1;
        cand_pick = CAND_W'(c);
      end
    end
  end

  // local sums that a finished node left in its row before the completion came
  logic [FOLD_DONE-1:0] fetch_ready;
  logic [   DONE_W-1:0] fetch_pick;
  logic                 fetch_any;

  logic                 alloc_fetch;

  // the local sum of a completion can be read in the cycle the completion comes
  assign alloc_fetch = job_valid_i && job_i.complete && (|job_i.member_mask) && row_valid[job_home] &&
      (row_hint[job_home] == LEVEL_DONE[HINT_W-1:0]);

  always_comb begin
    fetch_any  = alloc_fetch;
    fetch_pick = alloc_index;
    for (int e = FOLD_DONE - 1; e >= 0; e--) begin
      fetch_ready[e] = done_wait[e] && !cancelled(done_group_o[e]) && row_valid[done_home[e]] &&
          (row_hint[done_home[e]] == LEVEL_DONE[HINT_W-1:0]);
      if (fetch_ready[e] && !alloc_fetch) begin
        fetch_any  = 1'b1;
        fetch_pick = DONE_W'(e);
      end
    end
  end

  // decision
  fold_item_t                pick;
  logic                      pick_known;
  logic       [ LEVEL_W-1:0] pick_level;
  logic       [MEMBER_W-1:0] pick_row;
  logic                      pick_done;
  logic                      row_seen;
  logic                      pick_match;
  logic                      pick_deliver;
  logic                      write_room;
  logic                      decide_check;
  logic                      decide_claim;
  logic                      decide_deliver;
  logic                      decide_go;
  logic                      read_grant;

  assign pick = cand_item[cand_pick];
  assign pick_known = cand_pick != CAND_W'(CAND_CHAIN);
  assign pick_level = cand_level[cand_pick];
  assign pick_row = sibling(pick.member, pick.reps, pick_level);
  assign pick_done = pick_level == LEVEL_DONE;

  // A claim in the check stage is seen here in the same cycle. A row whose level hint matches
  // is read, and the check stage compares the whole level.
  always_comb begin
    row_seen = row_valid[pick_row] && (row_hint[pick_row] == pick_level[HINT_W-1:0]);
    if (stage_claim && (stage_row == pick_row)) begin
      row_seen = stage_level[HINT_W-1:0] == pick_level[HINT_W-1:0];
    end
  end

  // the partial of a node claimed in the check stage this cycle is not out of the adder in time
  logic pick_blocked;

  assign pick_blocked = chain_claim && (merged_home == pick_row);

  assign pick_match = !pick_done && row_seen;
  assign lookup_tag = pick.tag;
  assign pick_deliver = pick_done && lookup_hit;

  // room for this decision's write and for a claim in the check stage next cycle
  assign write_count = WRITE_COUNT_W'($countones(write_valid_q));
  assign write_room = 32'(write_count) - 32'(write_fire) + 32'(stage_claim) + 1 <= WRITES;

  assign decide_check = cand_any && !fetch_any && !pick_blocked && pick_match && write_room &&
      !inhibit;
  assign decide_deliver = cand_any && !fetch_any && !pick_blocked && pick_deliver;
  assign decide_claim = cand_any && !fetch_any && !pick_blocked && !pick_match && !pick_deliver &&
      write_room;

  assign fold_rd_valid_o = fetch_any || decide_check;
  assign fold_rd_member_o = alloc_fetch ? job_home : fetch_any ? done_home[fetch_pick] : pick_row;
  assign read_grant = fold_rd_valid_o && fold_rd_ready_i;
  assign fetch_valid = fetch_any && fold_rd_ready_i;
  assign fetch_index = fetch_pick;
  assign decide_go = decide_deliver || decide_claim || (decide_check && fold_rd_ready_i);

  always_comb begin
    step_d = '0;
    step_d.item = pick;
    step_d.pending = !pick_known;
    step_d.level = pick_level;
    step_d.row = pick_row;
    step_d.index = lookup_index;
    if (fetch_valid) begin
      step_d.kind = STEP_FETCH;
      step_d.item.tag.group = alloc_fetch ? job_i.group : done_group_o[fetch_pick];
      step_d.row = alloc_fetch ? job_home : done_home[fetch_pick];
      step_d.index = fetch_pick;
      step_d.pending = 1'b0;
    end else if (decide_check && read_grant) begin
      step_d.kind = STEP_CHECK;
    end else if (decide_deliver) begin
      step_d.kind = STEP_DELIVER;
    end
  end

  // adder flight
  always_comb begin
    flight1_d = '0;
    flight1_d.group = step_q.item.tag.group;
    if (check_add && !chain_claim) begin
      flight1_d.member = 1'b1;
      flight1_d.item = step_q.item;
      // the value travels in the adder
      flight1_d.item.value = '0;
      flight1_d.item.level = step_q.level + 1'b1;
      flight1_d.item.home = merged_home;
    end else if (top_take) begin
      flight1_d.top   = 1'b1;
      flight1_d.index = top_index;
      flight1_d.right = top_right;
      flight1_d.group = done_group_o[top_index];
    end
  end

  assign flight2_spill = flight2_q.member && !cancelled(flight2_q.group);
  assign top_sum_valid = flight2_q.top && !cancelled(flight2_q.group);

  // queue
  logic                        job_spill;
  logic       [           1:0] push_count;
  fold_item_t [           1:0] push_item;
  logic       [FOLD_ITEMS-1:0] pool_pop;

  assign job_spill = cand_valid[CAND_JOB] && !(decide_go && (cand_pick == CAND_W'(CAND_JOB)));

  always_comb begin
    push_count = '0;
    push_item  = '0;
    // a node from the adder that the decision did not take goes to the queue
    if (flight2_spill && !(decide_go && (cand_pick == CAND_W'(CAND_SPILL)))) begin
      push_item[0] = flight2_q.item;
      push_item[0].value = sum;
      push_count = 2'd1;
    end
    if (job_spill) begin
      push_item[push_count[0]] = job_item;
      push_count = push_count + 2'd1;
    end
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      pool_pop[i] = (decide_go && (cand_pick == CAND_W'(CAND_POOL + i))) ||
          (pool_valid_q[i] && cancelled(pool_q[i].tag.group));
    end
  end

  // free slots for the two pushes
  logic [1:0][FOLD_ITEMS-1:0] push_slot;

  always_comb begin
    logic [FOLD_ITEMS-1:0] taken;
    taken = pool_valid_q;
    push_slot = '0;
    for (int p = 0; p < 2; p++) begin
      for (int i = FOLD_ITEMS - 1; i >= 0; i--) begin
        if (!taken[i]) begin
          push_slot[p] = '0;
          push_slot[p][i] = 1'b1;
        end
      end
      if (32'(push_count) > p) begin
        taken = taken | push_slot[p];
      end else begin
        push_slot[p] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_valid_q <= '0;
    end else begin
      pool_valid_q <= (pool_valid_q & ~pool_pop) | push_slot[0] | push_slot[1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      if (push_slot[0][i]) begin
        pool_q[i] <= push_item[0];
      end else if (push_slot[1][i]) begin
        pool_q[i] <= push_item[1];
      end
    end
  end

  // row writes, with the check stage's claim ahead of the decision's
  write_t [1:0] write_in;
  logic   [1:0] write_in_pending;
  logic   [1:0] write_push;
  write_t       write_head;

  always_comb begin
    write_in = '0;
    write_push = '0;
    write_push[0] = stage_claim;
    write_in[0].row = stage_row;
    write_in[0].tag = step_q.item.tag;
    write_in[0].level = stage_level;
    write_in[0].value = own_value;
    write_push[1] = decide_claim;
    write_in_pending = {!pick_known, chain_claim};
    write_in[1].row = pick.home;
    write_in[1].tag = pick.tag;
    write_in[1].level = pick_level;
    write_in[1].value = pick.value;
  end

  // A row has at most one queued write, because a newer claim of the row makes the older write
  // useless. Forwarding to the check stage then needs no age order.
  logic [       1:0][WRITES-1:0] write_slot;
  logic [WRITES-1:0]             write_drop;
  logic [WRITES-1:0]             write_ready;

  always_comb begin
    logic [WRITES-1:0] taken;
    taken = write_valid_q & ~(write_sel &{WRITES{write_fire}});
    write_slot = '0;
    for (int p = 0; p < 2; p++) begin
      for (int i = WRITES - 1; i >= 0; i--) begin
        if (!taken[i]) begin
          write_slot[p] = '0;
          write_slot[p][i] = 1'b1;
        end
      end
      if (write_push[p]) begin
        taken = taken | write_slot[p];
      end else begin
        write_slot[p] = '0;
      end
    end
    for (int i = 0; i < WRITES; i++) begin
      write_drop[i] = cancelled(write_q[i].tag.group) ||
          (write_push[0] && (write_q[i].row == write_in[0].row)) ||
          (write_push[1] && (write_q[i].row == write_in[1].row));
    end
  end

  // lowest filled slot first
  always_comb begin
    write_ready = write_valid_q & ~write_pending_q;
    write_sel   = '0;
    for (int i = WRITES - 1; i >= 0; i--) begin
      if (write_ready[i]) begin
        write_sel = '0;
        write_sel[i] = 1'b1;
      end
    end
    write_head = '0;
    for (int i = 0; i < WRITES; i++) begin
      if (write_sel[i]) write_head = write_head | write_q[i];
    end
  end

  assign fold_wr_valid_o = |write_ready;
  assign fold_wr_member_o = write_head.row;
  assign write_fire = fold_wr_valid_o && fold_wr_ready_i;

  always_comb begin
    fold_row_t row;
    row = '0;
    row.tag = write_head.tag;
    row.level = write_head.level;
    row.value = write_head.value;
    fold_wr_data_o = row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q   <= '0;
      write_pending_q <= '0;
      write_early_q   <= '0;
    end else begin
      // a claim from the check stage gets its sum two cycles later, one from the decision one
      for (int i = 0; i < WRITES; i++) begin
        write_early_q[i] <= write_slot[0][i] && write_in_pending[0];
        if (write_pending_q[i] && !write_early_q[i] && sum_valid) begin
          write_pending_q[i] <= 1'b0;
        end
        // A write of an aborted group is dropped at once, because its row may be taken by
        // another episode as soon as the abort reaches the members.
        if (write_drop[i] || (write_fire && write_sel[i])) begin
          write_valid_q[i]   <= 1'b0;
          write_pending_q[i] <= 1'b0;
        end
        if (write_slot[0][i]) begin
          write_valid_q[i]   <= 1'b1;
          write_pending_q[i] <= write_in_pending[0];
        end
        if (write_slot[1][i]) begin
          write_valid_q[i]   <= 1'b1;
          write_pending_q[i] <= write_in_pending[1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WRITES; i++) begin
      if (write_pending_q[i] && !write_early_q[i] && sum_valid) begin
        write_q[i].value <= sum;
      end
      if (write_slot[0][i]) begin
        write_q[i] <= write_in[0];
      end
      if (write_slot[1][i]) begin
        write_q[i] <= write_in[1];
      end
    end
  end

  // valid bit and level hint per row
  logic [NUM_MEMBERS-1:0]             row_set;
  logic [NUM_MEMBERS-1:0]             row_clear;
  logic [NUM_MEMBERS-1:0][HINT_W-1:0] row_set_hint;

  always_comb begin
    for (int r = 0; r < NUM_MEMBERS; r++) begin
      row_set[r] = 1'b0;
      row_set_hint[r] = pick_level[HINT_W-1:0];
      if (decide_claim && (pick.home == MEMBER_W'(r))) begin
        row_set[r] = 1'b1;
      end
      if (stage_claim && (stage_row == MEMBER_W'(r))) begin
        row_set[r] = 1'b1;
        row_set_hint[r] = stage_level[HINT_W-1:0];
      end
      // a new arrival of the member means any partial still in its row is from an old episode
      row_clear[r] = (clear_valid_i && clear_members_i[r]) ||
          (cand_valid[CAND_JOB] && (job_i.member == MEMBER_W'(r))) ||
          ((check_add || fetch_done) && (step_q.row == MEMBER_W'(r)));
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

    logic              valid_q;
    logic [HINT_W-1:0] hint_q;

    always_ff @(posedge row_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= row_set[r];
      end
    end

    always_ff @(posedge row_clk) begin
      hint_q <= row_set_hint[r];
    end

    assign row_valid[r] = valid_q;
    assign row_hint[r]  = hint_q;
  end

  // pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      flight1_q <= '0;
      flight2_q <= '0;
    end else begin
      step_q <= step_d;
      flight1_q <= flight1_d;
      flight2_q <= flight1_q;
      flight2_q.member <= flight1_q.member && !cancelled(
          flight1_q.group
      ) && !(decide_go && (cand_pick == CAND_W'(CAND_CHAIN)));
      flight2_q.top <= flight1_q.top && !cancelled(flight1_q.group);
    end
  end

  ddb_fold_top u_top (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (job_valid_i && job_i.complete),
      .alloc_job_i   (job_i),
      .alloc_home_i  (job_home),
      .alloc_index_o (alloc_index),
      .lookup_tag_i  (lookup_tag),
      .lookup_hit_o  (lookup_hit),
      .lookup_index_o(lookup_index),
      .local_valid_i (local_valid),
      .local_index_i (local_index),
      .local_value_i (local_value),
      .wait_o        (done_wait),
      .home_o        (done_home),
      .fetch_valid_i (fetch_valid),
      .fetch_index_i (fetch_index),
      .add_valid_o   (top_valid),
      .add_a_o       (top_a),
      .add_b_o       (top_b),
      .add_take_i    (top_take),
      .add_index_o   (top_index),
      .add_right_o   (top_right),
      .sum_valid_i   (top_sum_valid),
      .sum_index_i   (flight2_q.index),
      .sum_right_i   (flight2_q.right),
      .sum_i         (sum),
      .cancel_valid_i(cancel_valid_i),
      .cancel_group_i(cancel_group_i),
      .free_o        (done_free_o),
      .busy_o        (done_busy_o),
      .group_o       (done_group_o),
      .out_ready_i   (out_ready_i),
      .up_valid_o    (up_valid_o),
      .up_msg_o      (up_msg_o),
      .dj_valid_o    (dj_valid_o),
      .dj_o          (dj_o),
      .retire_up_o   (retire_up_o),
      .retire_dj_o   (retire_dj_o)
  );

  // items held, for the scheduler's reservation
  logic [FOLD_ITEM_FREE_W-1:0] held;

  always_comb begin
    held = FOLD_ITEM_FREE_W'(step_q.kind == STEP_CHECK) + FOLD_ITEM_FREE_W'(flight1_q.member) +
        FOLD_ITEM_FREE_W'(flight2_q.member);
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      held = held + FOLD_ITEM_FREE_W'(pool_valid_q[i]);
    end
  end

  assign item_free_o = FOLD_ITEM_FREE_W'(FOLD_ITEMS) - held;

  // work of a group anywhere in the sequencer
  function automatic logic holds(logic [GROUP_W-1:0] group);
    holds = (job_valid_i && (job_i.group == group)) ||
        ((step_q.kind != STEP_NONE) && (step_q.item.tag.group == group)) ||
        ((flight1_q.member || flight1_q.top) && (flight1_q.group == group)) ||
        ((flight2_q.member || flight2_q.top) && (flight2_q.group == group));
    for (int i = 0; i < FOLD_ITEMS; i++) begin
      holds = holds || (pool_valid_q[i] && (pool_q[i].tag.group == group));
    end
    for (int i = 0; i < WRITES; i++) begin
      holds = holds || (write_valid_q[i] && (write_q[i].tag.group == group));
    end
    for (int e = 0; e < FOLD_DONE; e++) begin
      holds = holds || (done_busy_o[e] && (done_group_o[e] == group));
    end
  endfunction

  assign abort_busy_o = holds(abort_group_i);
  assign drain_busy_o = holds(drain_group_i);

  // checks
  logic unused_seq;
  assign unused_seq = ^{sum_tag, row_data.unused};

  `DDB_ASSERT(a_job_member, job_valid_i && job_i.count |-> job_i.member_mask[job_i.member])
  `DDB_ASSERT(a_job_cancel, !(job_valid_i && cancel_valid_i))
  `DDB_ASSERT(a_job_room, job_valid_i && job_i.count |-> held < FOLD_ITEM_FREE_W'(FOLD_ITEMS))
  `DDB_ASSERT(a_pool_room, 32'(push_count) <= FOLD_ITEMS - $countones(pool_valid_q))
  `DDB_ASSERT(a_write_room, 32'($countones(write_push)
              ) <= WRITES - 32'(write_count) + 32'(write_fire))
  `DDB_ASSERT(a_write_one_per_row,
              write_push[0] && write_push[1] |-> write_in[0].row != write_in[1].row)
  `DDB_ASSERT(a_pending_fill, (|(write_pending_q & ~write_early_q)) |-> sum_valid)
  `DDB_ASSERT(a_one_pending_fill, $countones(write_pending_q & ~write_early_q) <= 1)
  `DDB_ASSERT(a_step_pending_sum, (step_q.kind != STEP_NONE) && step_q.pending |-> sum_valid)
  `DDB_ASSERT(a_spill_sum, flight2_q.member || flight2_q.top |-> sum_valid)
  `DDB_ASSERT(a_one_set_per_row, !(decide_claim && stage_claim && (pick.home == stage_row)))
  `DDB_ASSERT(a_fetch_tag, fetch_done |-> row_data.tag.group == step_q.item.tag.group)
  `DDB_ASSERT(
      a_claim_free_row,
      decide_claim |-> !row_valid[pick.home] || row_clear[pick.home] || (row_hint[pick.home] != pick_level[HINT_W-1:0]))
  `DDB_ASSERT_KNOWN(a_known_ports, {fold_rd_valid_o, fold_wr_valid_o, up_valid_o, dj_valid_o})

endmodule
