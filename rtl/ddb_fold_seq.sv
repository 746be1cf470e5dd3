`include "ddb_assert.svh"

module ddb_fold_seq
  import ddb_pkg::*;
#(
    parameter int unsigned NUM_CTX = 4,
    parameter int unsigned LEAF_DEPTH = 4
) (
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // fold jobs from the engine
    input logic                    job_valid_i,
    input logic [     GROUP_W-1:0] job_group_i,
    input logic [     EPOCH_W-1:0] job_epoch_i,
    input logic                    job_sense_i,
    input logic [ NUM_MEMBERS-1:0] job_member_mask_i,
    input logic                    job_count_i,
    input logic [    MEMBER_W-1:0] job_member_i,
    input logic [        FP_W-1:0] job_operand_i,
    input logic                    job_complete_i,
    input logic                    job_root_i,
    input logic                    job_send_i,
    input logic [NUM_CHILDREN-1:0] job_child_mask_i,
    input logic [      DATA_W-1:0] job_acc_i,
    input logic [      DATA_W-1:0] job_park_i,

    // abort of a group
    input logic               cancel_valid_i,
    input logic [GROUP_W-1:0] cancel_group_i,

    // member result registers
    output logic                rd_valid_o,
    output logic [MEMBER_W-1:0] rd_member_o,
    input  logic [    FP_W-1:0] rd_result_i,
    output logic                wr_valid_o,
    output logic [MEMBER_W-1:0] wr_member_o,
    output logic [  DATA_W-1:0] wr_result_o,

    // contexts, for the scheduler
    output logic [$clog2(NUM_CTX+1)-1:0]              ctx_free_o,
    output logic [          NUM_CTX-1:0]              ctx_valid_o,
    output logic [          NUM_CTX-1:0]              ctx_complete_o,
    output logic [          NUM_CTX-1:0][GROUP_W-1:0] ctx_group_o,

    // finished episodes
    input  logic      out_ready_i,
    output logic      up_valid_o,
    output msg_t      up_msg_o,
    output logic      dj_valid_o,
    output down_job_t dj_o,
    output logic      retire_up_o,
    output logic      retire_dj_o
);

  localparam int unsigned FP_EXP_W = 8;
  localparam int unsigned FP_FRAC_W = 23;
  localparam int unsigned LEVELS = $clog2(NUM_MEMBERS);
  localparam int unsigned LEVEL_W = $clog2(LEVELS + 1);
  localparam int unsigned TOGGLE_W = NUM_MEMBERS - 1;
  localparam int unsigned CTX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned CTX_COUNT_W = $clog2(NUM_CTX + 1);
  localparam int unsigned LEAF_W = (LEAF_DEPTH > 1) ? $clog2(LEAF_DEPTH) : 1;
  localparam int unsigned LEAF_COUNT_W = $clog2(LEAF_DEPTH + 1);
  localparam int unsigned TOP_SLOTS = NUM_CHILDREN + 1;
  localparam int unsigned TOP_SLOT_W = $clog2(TOP_SLOTS);

  // top tree slots: the local sum, then the child partials in port order
  localparam logic [TOP_SLOT_W-1:0] TOP_LOCAL = '0;

  typedef enum logic [1:0] {
    KIND_WRITE = 2'd0,
    KIND_CHAIN = 2'd1,
    KIND_LOCAL = 2'd2,
    KIND_TOP   = 2'd3
  } kind_e;

  typedef enum logic [1:0] {
    TOP_A = 2'd0,
    TOP_B = 2'd1,
    TOP_D = 2'd2,
    TOP_F = 2'd3
  } top_e;

  typedef struct packed {
    kind_e               kind;
    logic [CTX_W-1:0]    ctx;
    logic [MEMBER_W-1:0] home;
    top_e                top;
  } tag_t;

  localparam int unsigned TAG_W = $bits(tag_t);

  typedef struct packed {
    logic                found;
    logic [LEVEL_W-1:0]  level;
    logic                own_left;
    logic [MEMBER_W-1:0] sibling_home;
    logic [MEMBER_W-1:0] toggle;
  } search_t;

  typedef struct packed {
    logic                valid;
    logic [CTX_W-1:0]    ctx;
    logic [MEMBER_W-1:0] member;
    logic                chain;
    logic                own_left;
    logic [LEVEL_W-1:0]  level;
    logic [MEMBER_W-1:0] slot;
    logic [FP_W-1:0]     value;
  } pair_t;

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic [MEMBER_W-1:0] member;
    logic [FP_W-1:0]     value;
  } leaf_t;

  typedef struct packed {
    logic             live;
    logic [CTX_W-1:0] ctx;
  } shadow_t;

  // lowest member of mask inside the node of the given level that holds slot
  function automatic logic [MEMBER_W-1:0] lowest_member(
      logic [NUM_MEMBERS-1:0] mask, logic [LEVEL_W-1:0] level, logic [MEMBER_W-1:0] slot);
    lowest_member = '0;
    for (int i = NUM_MEMBERS - 1; i >= 0; i--) begin
      if (mask[i] && (((MEMBER_W'(i) ^ slot) >> level) == '0)) begin
        lowest_member = MEMBER_W'(i);
      end
    end
  endfunction

  // first ancestor above a node whose other child holds a member; the levels in between pass
  function automatic search_t search(logic [NUM_MEMBERS-1:0] mask, logic [LEVEL_W-1:0] level,
                                     logic [MEMBER_W-1:0] slot);
    logic [LEVELS-1:0][NUM_MEMBERS-1:0] present;
    logic [LEVEL_W-1:0] stop;
    logic [MEMBER_W-1:0] sibling;
    logic [MEMBER_W-1:0] heap;

    present[0] = mask;
    for (int unsigned l = 1; l < LEVELS; l++) begin
      present[l] = '0;
      for (int unsigned i = 0; i < (NUM_MEMBERS >> l); i++) begin
        present[l][i] = present[l-1][2*i] | present[l-1][2*i+1];
      end
    end

    search = '0;
    stop   = '0;
    for (int l = LEVELS - 1; l >= 0; l--) begin
      if ((LEVEL_W'(l) >= level) && present[l][(slot>>l)^MEMBER_W'(1)]) begin
        search.found = 1'b1;
        stop = LEVEL_W'(l);
      end
    end

    sibling = slot ^ (MEMBER_W'(1) << stop);
    heap = (MEMBER_W'(1) << (LEVEL_W'(LEVELS - 1) - stop)) + (slot >> (stop + 1'b1));
    search.level = stop + 1'b1;
    search.own_left = ((slot >> stop) & MEMBER_W'(1)) == '0;
    search.sibling_home = lowest_member(mask, stop, sibling);
    search.toggle = heap - 1'b1;
  endfunction

  // contexts
  logic    [NUM_CTX-1:0]                             ctx_valid_q;
  logic    [NUM_CTX-1:0][     GROUP_W-1:0]           ctx_group_q;
  logic    [NUM_CTX-1:0][ NUM_MEMBERS-1:0]           ctx_mask_q;
  logic    [NUM_CTX-1:0][    TOGGLE_W-1:0]           toggle_q;
  logic    [NUM_CTX-1:0][    TOGGLE_W-1:0]           toggle_d;
  logic    [NUM_CTX-1:0]                             local_done_q;
  logic    [NUM_CTX-1:0]                             complete_q;
  logic    [NUM_CTX-1:0]                             root_q;
  logic    [NUM_CTX-1:0]                             send_q;
  logic    [NUM_CTX-1:0][     EPOCH_W-1:0]           epoch_q;
  logic    [NUM_CTX-1:0]                             sense_q;
  logic    [NUM_CTX-1:0][NUM_CHILDREN-1:0]           child_q;
  logic    [NUM_CTX-1:0][   TOP_SLOTS-1:0][FP_W-1:0] slot_q;
  logic    [NUM_CTX-1:0][   TOP_SLOTS-1:0][FP_W-1:0] slot_d;
  logic    [NUM_CTX-1:0][             3:0]           issued_q;
  logic    [NUM_CTX-1:0][             3:0]           done_q;
  logic    [NUM_CTX-1:0][     NUM_CTX-1:0]           older_q;

  // adder
  logic                                              add_valid;
  logic    [   FP_W-1:0]                             add_a;
  logic    [   FP_W-1:0]                             add_b;
  tag_t                                              add_tag;
  logic                                              sum_valid;
  logic    [   FP_W-1:0]                             sum;
  tag_t                                              sum_tag;
  shadow_t [        1:0]                             shadow_q;
  shadow_t [        1:0]                             shadow_d;
  logic                                              sum_live;

  ddb_fp32_add #(
      .TAG_W(TAG_W)
  ) u_add (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (add_valid),
      .a_i        (add_a),
      .b_i        (add_b),
      .tag_i      (add_tag),
      .out_valid_o(sum_valid),
      .sum_o      (sum),
      .tag_o      (sum_tag)
  );

  // context of a job and of a cancel
  logic [NUM_CTX-1:0] job_hit;
  logic [NUM_CTX-1:0] cancel_hit;
  logic [NUM_CTX-1:0] alloc_now;
  logic [NUM_CTX-1:0] complete_now;
  logic [NUM_CTX-1:0] free_now;
  logic [  CTX_W-1:0] job_ctx;
  logic [  CTX_W-1:0] free_ctx;
  logic               free_any;

  always_comb begin
    free_ctx = '0;
    free_any = 1'b0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      job_hit[c] = ctx_valid_q[c] && (ctx_group_q[c] == job_group_i);
      cancel_hit[c] = cancel_valid_i && ctx_valid_q[c] && (ctx_group_q[c] == cancel_group_i);
      if (!ctx_valid_q[c]) begin
        free_ctx = CTX_W'(c);
        free_any = 1'b1;
      end
    end

    job_ctx = free_ctx;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (job_hit[c]) begin
        job_ctx = CTX_W'(c);
      end
    end

    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      alloc_now[c] = job_valid_i && !(|job_hit) && (free_ctx == CTX_W'(c));
      complete_now[c] = job_valid_i && job_complete_i && (job_ctx == CTX_W'(c));
    end
  end

  function automatic logic cancelled(logic [NUM_CTX-1:0] hit, logic [CTX_W-1:0] ctx);
    cancelled = hit[ctx];
  endfunction

  // result of the adder
  assign sum_live = shadow_q[1].live && !cancelled(cancel_hit, shadow_q[1].ctx);

  logic local_out;
  logic top_out;

  assign local_out = sum_live && (sum_tag.kind == KIND_LOCAL);
  assign top_out = sum_live && (sum_tag.kind == KIND_TOP);

  assign wr_valid_o = sum_live && (sum_tag.kind == KIND_WRITE);
  assign wr_member_o = sum_tag.home;
  assign wr_result_o = {{(DATA_W - FP_W) {1'b0}}, sum};

  // leaf queue
  leaf_t   [  LEAF_DEPTH-1:0] leaf_q;
  logic    [  LEAF_DEPTH-1:0] leaf_dead_q;
  logic    [      LEAF_W-1:0] leaf_head_q;
  logic    [      LEAF_W-1:0] leaf_tail_q;
  logic    [LEAF_COUNT_W-1:0] leaf_count_q;
  logic                       leaf_push;
  logic                       leaf_pop;
  leaf_t                      leaf_in;

  // leaf decision, from the queue head or straight from the job
  logic                       leaf_valid;
  logic                       leaf_dead;
  logic    [       CTX_W-1:0] leaf_ctx;
  logic    [    MEMBER_W-1:0] leaf_member;
  logic    [        FP_W-1:0] leaf_value;
  logic    [ NUM_MEMBERS-1:0] leaf_mask;
  search_t                    leaf_search;
  logic                       leaf_toggle;
  logic                       leaf_first;
  logic                       leaf_second;
  logic                       leaf_root;
  logic                       leaf_commit;
  logic                       leaf_from_job;

  assign leaf_in.ctx = job_ctx;
  assign leaf_in.member = job_member_i;
  assign leaf_in.value = job_operand_i;

  always_comb begin
    leaf_from_job = leaf_count_q == '0;
    if (leaf_from_job) begin
      leaf_valid = job_valid_i && job_count_i;
      leaf_dead = 1'b0;
      leaf_ctx = job_ctx;
      leaf_member = job_member_i;
      leaf_value = job_operand_i;
      leaf_mask = job_member_mask_i;
    end else begin
      leaf_valid = 1'b1;
      leaf_dead = leaf_dead_q[leaf_head_q] || cancelled(cancel_hit, leaf_q[leaf_head_q].ctx);
      leaf_ctx = leaf_q[leaf_head_q].ctx;
      leaf_member = leaf_q[leaf_head_q].member;
      leaf_value = leaf_q[leaf_head_q].value;
      leaf_mask = ctx_mask_q[leaf_q[leaf_head_q].ctx];
    end
  end

  assign leaf_search = search(leaf_mask, '0, leaf_member);
  assign leaf_toggle = toggle_q[leaf_ctx][leaf_search.toggle];
  assign leaf_first  = leaf_search.found && !leaf_toggle;
  assign leaf_second = leaf_search.found && leaf_toggle;
  assign leaf_root   = !leaf_search.found;

  // member add at issue
  pair_t                     pair_q;
  logic    [       FP_W-1:0] hold_q;
  logic                      pair_live;
  logic    [NUM_MEMBERS-1:0] pair_mask;
  search_t                   pair_search;
  logic                      pair_toggle;
  logic                      pair_chain;
  logic    [   MEMBER_W-1:0] pair_home;
  logic    [       FP_W-1:0] pair_own;

  assign pair_live = pair_q.valid && !cancelled(cancel_hit, pair_q.ctx);
  assign pair_mask = ctx_mask_q[pair_q.ctx];
  assign pair_search = search(pair_mask, pair_q.level, pair_q.slot);
  assign pair_home = lowest_member(pair_mask, pair_q.level, pair_q.slot);

  // a first leaf claims its node ahead of the add in the same cycle
  assign pair_toggle = toggle_q[pair_q.ctx][pair_search.toggle] ^
      (leaf_valid && !leaf_dead && leaf_first && (leaf_ctx == pair_q.ctx) &&
       (leaf_search.toggle == pair_search.toggle));
  assign pair_chain = pair_live && pair_search.found && pair_toggle;
  assign pair_own = pair_q.chain ? sum : pair_q.value;

  // the read address is spent by the time the add issues
  logic unused_pair_member;
  assign unused_pair_member = ^pair_q.member;

  // a second leaf needs the read port next cycle and the adder the cycle after
  assign leaf_commit = leaf_valid && !leaf_dead && (!leaf_second || !pair_chain);
  assign leaf_pop = !leaf_from_job && (leaf_dead || leaf_commit);
  assign leaf_push = job_valid_i && job_count_i && !(leaf_from_job && leaf_commit);

  // toggles
  always_comb begin
    toggle_d = toggle_q;
    if (leaf_commit && !leaf_root) begin
      toggle_d[leaf_ctx][leaf_search.toggle] = !leaf_toggle;
    end
    if (pair_live && pair_search.found) begin
      toggle_d[pair_q.ctx][pair_search.toggle] = !pair_toggle;
    end
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (free_now[c]) begin
        toggle_d[c] = '0;
      end
    end
  end

  // read stage
  pair_t pair_read_q;
  pair_t pair_read_d;

  always_comb begin
    pair_read_d = '0;
    if (pair_chain) begin
      pair_read_d.valid = 1'b1;
      pair_read_d.ctx = pair_q.ctx;
      pair_read_d.member = pair_search.sibling_home;
      pair_read_d.chain = 1'b1;
      pair_read_d.own_left = pair_search.own_left;
      pair_read_d.level = pair_search.level;
      pair_read_d.slot = pair_q.slot;
    end else if (leaf_commit && leaf_second) begin
      pair_read_d.valid = 1'b1;
      pair_read_d.ctx = leaf_ctx;
      pair_read_d.member = leaf_search.sibling_home;
      pair_read_d.own_left = leaf_search.own_left;
      pair_read_d.level = leaf_search.level;
      pair_read_d.slot = leaf_member;
      pair_read_d.value = leaf_value;
    end
  end

  assign rd_valid_o  = pair_read_q.valid;
  assign rd_member_o = pair_read_q.member;

  // a node written this cycle is forwarded to the read
  logic [FP_W-1:0] hold_d;

  assign hold_d = (wr_valid_o && (wr_member_o == pair_read_q.member)) ? sum : rd_result_i;

  // top tree per context: A = L + C0, B = C1 + C2, D = A + B, F = D + C3
  logic [NUM_CTX-1:0]                                   completed;
  logic [NUM_CTX-1:0][NUM_CHILDREN-1:0]                 children;
  logic [NUM_CTX-1:0]                                   local_present;
  logic [NUM_CTX-1:0][             3:0]                 top_need;
  logic [NUM_CTX-1:0][             3:0]                 top_ready;
  logic [NUM_CTX-1:0][             3:0]                 top_now;
  logic [NUM_CTX-1:0][             3:0][TOP_SLOT_W-1:0] top_dest;
  logic [NUM_CTX-1:0]                                   final_ready;
  logic [NUM_CTX-1:0][        FP_W-1:0]                 final_value;
  logic [NUM_CTX-1:0][        FP_W-1:0]                 top_a;
  logic [NUM_CTX-1:0][        FP_W-1:0]                 top_b;
  top_e [NUM_CTX-1:0]                                   top_op;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      logic [NUM_CHILDREN-1:0][FP_W-1:0] partial;
      logic [FP_W-1:0] value_l;
      logic [FP_W-1:0] value_a;
      logic [FP_W-1:0] value_b;
      logic [FP_W-1:0] value_d;
      logic local_avail;
      logic present_a;
      logic present_b;
      logic present_d;
      logic done_a;
      logic done_b;
      logic done_d;
      logic done_f;
      logic [TOP_SLOT_W-1:0] where_a;
      logic [TOP_SLOT_W-1:0] where_b;
      logic [TOP_SLOT_W-1:0] where_d;

      completed[c] = complete_q[c] || complete_now[c];
      children[c] = complete_q[c] ? child_q[c] : job_child_mask_i;
      local_present[c] = alloc_now[c] ? (|job_member_mask_i) : (|ctx_mask_q[c]);
      for (int unsigned i = 0; i < NUM_CHILDREN; i++) begin
        partial[i] = complete_q[c] ? slot_q[c][i+1] : (i < 2 ? job_acc_i[FP_W*(i%2)+:FP_W] :
            job_park_i[FP_W*(i%2)+:FP_W]);
      end

      for (int unsigned t = 0; t < 4; t++) begin
        top_now[c][t] = top_out && (sum_tag.ctx == CTX_W'(c)) && (sum_tag.top == top_e'(t));
      end

      // presence and result slots
      present_a = local_present[c] || children[c][0];
      present_b = children[c][1] || children[c][2];
      present_d = present_a || present_b;
      top_need[c][TOP_A] = local_present[c] && children[c][0];
      top_need[c][TOP_B] = children[c][1] && children[c][2];
      top_need[c][TOP_D] = present_a && present_b;
      top_need[c][TOP_F] = present_d && children[c][3];
      where_a = local_present[c] ? TOP_LOCAL : TOP_SLOT_W'(1);
      where_b = children[c][1] ? TOP_SLOT_W'(2) : TOP_SLOT_W'(3);
      where_d = present_a ? where_a : where_b;
      top_dest[c][TOP_A] = TOP_LOCAL;
      top_dest[c][TOP_B] = TOP_SLOT_W'(2);
      top_dest[c][TOP_D] = where_a;
      top_dest[c][TOP_F] = where_d;

      // values, with the adder result taken as it leaves
      local_avail = local_done_q[c] || (local_out && (sum_tag.ctx == CTX_W'(c)));
      value_l = (local_out && (sum_tag.ctx == CTX_W'(c))) ? sum : slot_q[c][TOP_LOCAL];

      done_a = top_need[c][TOP_A] ? (done_q[c][TOP_A] || top_now[c][TOP_A]) :
          (!local_present[c] || local_avail);
      value_a = top_need[c][TOP_A] ? (top_now[c][TOP_A] ? sum : slot_q[c][TOP_LOCAL]) :
          (local_present[c] ? value_l : partial[0]);

      done_b = !top_need[c][TOP_B] || done_q[c][TOP_B] || top_now[c][TOP_B];
      value_b = top_need[c][TOP_B] ? (top_now[c][TOP_B] ? sum : slot_q[c][2]) :
          (children[c][1] ? partial[1] : partial[2]);

      done_d = top_need[c][TOP_D] ? (done_q[c][TOP_D] || top_now[c][TOP_D]) :
          (present_a ? done_a : done_b);
      value_d = top_need[c][TOP_D] ? (top_now[c][TOP_D] ? sum : slot_q[c][where_a]) :
          (present_a ? value_a : value_b);

      done_f = top_need[c][TOP_F] ? (done_q[c][TOP_F] || top_now[c][TOP_F]) : done_d;
      if (top_need[c][TOP_F]) begin
        final_value[c] = top_now[c][TOP_F] ? sum : slot_q[c][where_d];
      end else if (present_d) begin
        final_value[c] = value_d;
      end else if (children[c][3]) begin
        final_value[c] = partial[3];
      end else begin
        final_value[c] = FP_NEG_ZERO;
      end
      final_ready[c] = complete_q[c] && done_f;

      top_ready[c][TOP_A] = completed[c] && top_need[c][TOP_A] && local_avail &&
          !issued_q[c][TOP_A];
      top_ready[c][TOP_B] = completed[c] && top_need[c][TOP_B] && !issued_q[c][TOP_B];
      top_ready[c][TOP_D] = completed[c] && top_need[c][TOP_D] && done_a && done_b &&
          !issued_q[c][TOP_D];
      top_ready[c][TOP_F] = completed[c] && top_need[c][TOP_F] && done_d && !issued_q[c][TOP_F];

      // operands of the first ready step
      top_op[c] = TOP_F;
      top_a[c] = value_d;
      top_b[c] = partial[3];
      if (top_ready[c][TOP_A]) begin
        top_op[c] = TOP_A;
        top_a[c]  = value_l;
        top_b[c]  = partial[0];
      end else if (top_ready[c][TOP_B]) begin
        top_op[c] = TOP_B;
        top_a[c]  = partial[1];
        top_b[c]  = partial[2];
      end else if (top_ready[c][TOP_D]) begin
        top_op[c] = TOP_D;
        top_a[c]  = value_a;
        top_b[c]  = value_b;
      end
    end
  end

  // adder issue: a member add has a fixed slot, the top tree takes the others
  logic             top_issue;
  logic [CTX_W-1:0] top_ctx;

  always_comb begin
    top_issue = 1'b0;
    top_ctx   = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (|top_ready[c]) begin
        top_issue = !pair_live;
        top_ctx   = CTX_W'(c);
      end
    end
  end

  always_comb begin
    add_valid = pair_live || top_issue;
    add_tag   = '0;
    if (pair_live) begin
      add_a = pair_q.own_left ? pair_own : hold_q;
      add_b = pair_q.own_left ? hold_q : pair_own;
      add_tag.ctx = pair_q.ctx;
      add_tag.home = pair_home;
      if (!pair_search.found) begin
        add_tag.kind = KIND_LOCAL;
      end else if (pair_chain) begin
        add_tag.kind = KIND_CHAIN;
      end else begin
        add_tag.kind = KIND_WRITE;
      end
    end else begin
      add_a = top_a[top_ctx];
      add_b = top_b[top_ctx];
      add_tag.kind = KIND_TOP;
      add_tag.ctx = top_ctx;
      add_tag.top = top_op[top_ctx];
    end
  end

  always_comb begin
    shadow_d[0].live = add_valid && !cancelled(cancel_hit, add_tag.ctx);
    shadow_d[0].ctx  = add_tag.ctx;
    shadow_d[1].live = shadow_q[0].live && !cancelled(cancel_hit, shadow_q[0].ctx);
    shadow_d[1].ctx  = shadow_q[0].ctx;
  end

  // a lone NaN passes up the tree without an add, so it is made canonical here
  function automatic logic [FP_W-1:0] canonical(logic [FP_W-1:0] value);
    logic nan;
    nan = (&value[FP_W-2-:FP_EXP_W]) && (|value[FP_FRAC_W-1:0]);
    canonical = nan ? FP_QNAN : value;
  endfunction

  logic [   FP_W-1:0] out_sum;

  // output in completion order
  logic [NUM_CTX-1:0] oldest;
  logic               out_any;
  logic [  CTX_W-1:0] out_ctx;
  logic               out_valid;
  logic               out_fire;

  always_comb begin
    out_any = 1'b0;
    out_ctx = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      oldest[c] = complete_q[c] && !(|(older_q[c] & complete_q));
      if (oldest[c]) begin
        out_any = 1'b1;
        out_ctx = CTX_W'(c);
      end
    end
  end

  assign out_sum = canonical(final_value[out_ctx]);
  // an ARRIVE whose parent link was down at completion is dropped, as the engine drops its own
  logic out_drop;

  assign out_drop   = !root_q[out_ctx] && !send_q[out_ctx];
  assign out_valid  = out_any && final_ready[out_ctx] && !cancel_hit[out_ctx];
  assign out_fire   = out_valid && (out_ready_i || out_drop);
  assign up_valid_o = out_valid && !root_q[out_ctx] && !out_drop;
  assign dj_valid_o = out_valid && root_q[out_ctx];

  always_comb begin
    up_msg_o = '0;
    up_msg_o.ftype = FLIT_ARRIVE;
    up_msg_o.group = FLIT_GROUP_W'(ctx_group_q[out_ctx]);
    up_msg_o.sense = sense_q[out_ctx];
    up_msg_o.epoch = epoch_q[out_ctx];
    up_msg_o.op = OP_FADD;
    up_msg_o.operand = {{(DATA_W - FP_W) {1'b0}}, out_sum};

    dj_o = '0;
    dj_o.kind = DJ_RELEASE;
    dj_o.group = ctx_group_q[out_ctx];
    dj_o.epoch = epoch_q[out_ctx];
    dj_o.sense = sense_q[out_ctx];
    dj_o.outcome = OUT_RELEASED;
    dj_o.local_members = 1'b1;
    dj_o.child_ports = child_q[out_ctx];
    dj_o.op = OP_FADD;
    dj_o.result = {{(DATA_W - FP_W) {1'b0}}, out_sum};
  end

  // a completed context that leaves hands its output reservation back
  always_comb begin
    retire_up_o = 1'b0;
    retire_dj_o = 1'b0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      free_now[c] = cancel_hit[c] || (out_fire && (out_ctx == CTX_W'(c)));
      if (complete_q[c] && free_now[c]) begin
        retire_up_o = retire_up_o || (!root_q[c] && send_q[c]);
        retire_dj_o = retire_dj_o || root_q[c];
      end
    end
  end

  // slot writes
  always_comb begin
    slot_d = slot_q;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (complete_now[c]) begin
        slot_d[c][1] = job_acc_i[FP_W-1:0];
        slot_d[c][2] = job_acc_i[DATA_W-1-:FP_W];
        slot_d[c][3] = job_park_i[FP_W-1:0];
        slot_d[c][4] = job_park_i[DATA_W-1-:FP_W];
      end
    end
    if (leaf_commit && leaf_root) begin
      slot_d[leaf_ctx][TOP_LOCAL] = leaf_value;
    end
    if (local_out) begin
      slot_d[sum_tag.ctx][TOP_LOCAL] = sum;
    end
    if (top_out) begin
      slot_d[sum_tag.ctx][top_dest[sum_tag.ctx][sum_tag.top]] = sum;
    end
  end

  // context state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      ctx_group_q <= '0;
      ctx_mask_q <= '0;
      toggle_q <= '0;
      local_done_q <= '0;
      complete_q <= '0;
      root_q <= '0;
      send_q <= '0;
      epoch_q <= '0;
      sense_q <= '0;
      child_q <= '0;
      issued_q <= '0;
      done_q <= '0;
      older_q <= '0;
    end else begin
      toggle_q <= toggle_d;
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (alloc_now[c]) begin
          ctx_valid_q[c] <= 1'b1;
          ctx_group_q[c] <= job_group_i;
          ctx_mask_q[c]  <= job_member_mask_i;
        end

        if (complete_now[c]) begin
          complete_q[c] <= 1'b1;
          root_q[c] <= job_root_i;
          send_q[c] <= job_send_i;
          epoch_q[c] <= job_epoch_i;
          sense_q[c] <= job_sense_i;
          child_q[c] <= job_child_mask_i;
          older_q[c] <= complete_q & ~free_now;
        end

        if (top_issue && (top_ctx == CTX_W'(c))) begin
          issued_q[c][top_op[c]] <= 1'b1;
        end
        if (top_out && (sum_tag.ctx == CTX_W'(c))) begin
          done_q[c][sum_tag.top] <= 1'b1;
        end
        if ((local_out && (sum_tag.ctx == CTX_W'(c))) ||
            (leaf_commit && leaf_root && (leaf_ctx == CTX_W'(c)))) begin
          local_done_q[c] <= 1'b1;
        end

        for (int unsigned k = 0; k < NUM_CTX; k++) begin
          if (free_now[k]) begin
            older_q[c][k] <= 1'b0;
          end
        end

        if (free_now[c]) begin
          ctx_valid_q[c] <= 1'b0;
          complete_q[c] <= 1'b0;
          local_done_q[c] <= 1'b0;
          issued_q[c] <= '0;
          done_q[c] <= '0;
          older_q[c] <= '0;
        end
      end
    end
  end

  // slots hold data only
  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
  end

  // leaf queue
  function automatic logic [LEAF_W-1:0] leaf_next(logic [LEAF_W-1:0] index);
    leaf_next = (32'(index) == LEAF_DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_head_q  <= '0;
      leaf_tail_q  <= '0;
      leaf_count_q <= '0;
      leaf_dead_q  <= '0;
    end else begin
      if (leaf_pop) begin
        leaf_head_q <= leaf_next(leaf_head_q);
      end
      if (leaf_push) begin
        leaf_tail_q <= leaf_next(leaf_tail_q);
      end
      leaf_count_q <= leaf_count_q + LEAF_COUNT_W'(leaf_push) - LEAF_COUNT_W'(leaf_pop);
      for (int unsigned i = 0; i < LEAF_DEPTH; i++) begin
        if (cancel_hit[leaf_q[i].ctx]) begin
          leaf_dead_q[i] <= 1'b1;
        end
      end
      if (leaf_push) begin
        leaf_dead_q[leaf_tail_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (leaf_push) begin
      leaf_q[leaf_tail_q] <= leaf_in;
    end
  end

  // member add pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_read_q <= '0;
      pair_q <= '0;
      shadow_q <= '0;
    end else begin
      pair_read_q <= pair_read_d;
      pair_q <= pair_read_q;
      pair_q.valid <= pair_read_q.valid && !cancelled(cancel_hit, pair_read_q.ctx);
      shadow_q <= shadow_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_read_q.valid) begin
      hold_q <= hold_d;
    end
  end

  // scheduler view
  always_comb begin
    ctx_free_o = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      ctx_free_o = ctx_free_o + CTX_COUNT_W'(!ctx_valid_q[c]);
    end
  end

  assign ctx_valid_o = ctx_valid_q;
  assign ctx_complete_o = complete_q;
  assign ctx_group_o = ctx_group_q;

  // checks
  `DDB_ASSERT(a_job_context, job_valid_i |-> (|job_hit) || free_any)
  `DDB_ASSERT(a_job_one_context, $onehot0(job_hit))
  `DDB_ASSERT(a_job_member, job_valid_i && job_count_i |-> job_member_mask_i[job_member_i])
  `DDB_ASSERT(a_job_mask, job_valid_i && (|job_hit) |-> ctx_mask_q[job_ctx] == job_member_mask_i)
  `DDB_ASSERT(a_job_cancel, !(job_valid_i && cancel_valid_i))
  `DDB_ASSERT(a_job_complete_once, job_valid_i && job_complete_i |-> !complete_q[job_ctx])
  `DDB_ASSERT(a_leaf_room, leaf_push |-> (32'(leaf_count_q) < LEAF_DEPTH) || leaf_pop)
  `DDB_ASSERT(a_read_one, !(pair_chain && leaf_commit && leaf_second))
  `DDB_ASSERT(
      a_chain_source,
      pair_live && pair_q.chain |-> sum_live && (sum_tag.kind == KIND_CHAIN) && (sum_tag.ctx == pair_q.ctx))
  `DDB_ASSERT(a_shadow_adder, shadow_q[1].live |-> sum_valid)
  `DDB_ASSERT(a_write_live, wr_valid_o |-> ctx_valid_q[sum_tag.ctx])
  `DDB_ASSERT(a_write_member, wr_valid_o |-> ctx_mask_q[sum_tag.ctx][wr_member_o])
  `DDB_ASSERT(a_read_member, rd_valid_o |-> ctx_mask_q[pair_read_q.ctx][rd_member_o])
  `DDB_ASSERT(a_out_one, !(up_valid_o && dj_valid_o))
  `DDB_ASSERT(a_up_hold, up_valid_o && !out_ready_i |=> up_valid_o || cancel_hit[$past(out_ctx)])
  `DDB_ASSERT(a_dj_hold, dj_valid_o && !out_ready_i |=> dj_valid_o || cancel_hit[$past(out_ctx)])
  `DDB_ASSERT_KNOWN(a_known_valid, {up_valid_o, dj_valid_o, wr_valid_o, rd_valid_o})

endmodule
