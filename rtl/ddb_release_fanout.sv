`include "ddb_assert.svh"

module ddb_release_fanout
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // jobs from the engine
    input  logic                      dj_valid_i,
    input  down_job_t                 dj_i,
    output logic      [DJ_FREE_W-1:0] dj_free_o,

    // member release, which waits while the result row cannot be written
    output logic            rel_valid_o,
    output member_release_t rel_o,
    input  logic            rel_ready_i,

    // fold work of the head job's group
    output logic [GROUP_W-1:0] fold_group_o,
    input  logic               fold_busy_i,

    // child links
    output logic [NUM_CHILDREN-1:0] child_tx_valid_o,
    output msg_t [NUM_CHILDREN-1:0] child_tx_msg_o,
    input  logic [NUM_CHILDREN-1:0] child_tx_ready_i,

    // child flits not yet queued, for the links' NULL hold
    output logic                    parent_hold_o,
    output logic [NUM_CHILDREN-1:0] child_hold_o
);

  localparam int unsigned JOB_PTR_W = (DJ_DEPTH > 1) ? $clog2(DJ_DEPTH) : 1;

  down_job_t [DJ_DEPTH-1:0] jobs;
  logic [JOB_PTR_W-1:0] head_q;
  logic [JOB_PTR_W-1:0] tail_q;
  logic [DJ_FREE_W-1:0] count_q;
  logic written_q;
  logic sent_q;

  down_job_t head;
  logic head_valid;
  logic children_ready;
  logic members_ready;
  logic abort_held;
  logic pop;
  logic bypass;
  msg_t flit_msg;

  assign head = jobs[head_q];
  assign head_valid = count_q != '0;

  // A release that finds the queue empty sends its child flits in the cycle it arrives, and
  // only its member write waits at the head. Aborts always go through the head for the fold hold.
  assign bypass = dj_valid_i && (count_q == '0) && (dj_i.kind == DJ_RELEASE) &&
      (&(child_tx_ready_i | ~dj_i.child_ports));

  // a link that is not in child_ports never holds a job back
  assign children_ready = sent_q || (&(child_tx_ready_i | ~head.child_ports));
  // An abort reaches the members only once the fold sequencer holds no work of the group, so
  // that no late partial of the aborted episode lands in a row that a member's next episode uses.
  assign fold_group_o = head.group;
  assign abort_held = (head.kind == DJ_ABORT) && fold_busy_i;
  assign members_ready = !head.local_members || written_q || (rel_valid_o && rel_ready_i);
  assign pop = head_valid && children_ready && members_ready && !abort_held;

  function automatic logic [JOB_PTR_W-1:0] next_ptr(logic [JOB_PTR_W-1:0] ptr);
    next_ptr = (32'(ptr) == DJ_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // job queue, one gated clock per entry
  for (genvar i = 0; i < DJ_DEPTH; i++) begin : g_job
    logic job_clk;
    down_job_t job_q;

    ddb_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (dj_valid_i && (tail_q == JOB_PTR_W'(i))),
        .test_en_i(1'b0),
        .clk_o    (job_clk)
    );

    always_ff @(posedge job_clk) begin
      job_q <= dj_i;
    end

    assign jobs[i] = job_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      written_q <= 1'b0;
      sent_q <= 1'b0;
    end else begin
      if (dj_valid_i) begin
        tail_q <= next_ptr(tail_q);
      end

      if (pop) begin
        head_q <= next_ptr(head_q);
      end

      count_q <= count_q + DJ_FREE_W'(dj_valid_i) - DJ_FREE_W'(pop);

      // the member write is issued once, and children may hold the job after it
      written_q <= (written_q || (rel_valid_o && rel_ready_i)) && !pop;
      sent_q <= bypass || (sent_q && !pop);
    end
  end

  assign dj_free_o = DJ_FREE_W'(DJ_DEPTH) - count_q;

  // member write
  always_comb begin
    rel_o = '0;
    rel_o.group = head.group;
    rel_o.epoch = head.epoch;
    rel_o.sense = head.sense;
    rel_o.match_sense = head.kind == DJ_RELEASE;
    rel_o.outcome = head.outcome;
    rel_o.result = head.result;
  end

  assign rel_valid_o = head_valid && head.local_members && !written_q && !abort_held;

  // outcome, members and ports are not part of the flit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic msg_t job_msg(down_job_t job);
    msg_t msg;
    msg = '0;
    msg.ftype = (job.kind == DJ_RELEASE) ? FLIT_RELEASE : FLIT_ABORT;
    msg.group = FLIT_GROUP_W'(job.group);
    msg.sense = job.sense;
    msg.epoch = job.epoch;
    msg.op = job.op;
    msg.operand = job.result;
    return msg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // child flits, from the arriving job on a bypass and from the head otherwise
  assign flit_msg = bypass ? job_msg(dj_i) : job_msg(head);

  always_comb begin
    for (int unsigned p = 0; p < NUM_CHILDREN; p++) begin
      child_tx_valid_o[p] = bypass ? dj_i.child_ports[p] : (pop && !sent_q && head.child_ports[p]);
      child_tx_msg_o[p]   = flit_msg;
    end
  end

  // NULL hold: every queued job whose flits have not gone, which is all but a sent head
  assign parent_hold_o = 1'b0;

  always_comb begin
    child_hold_o = '0;
    for (int unsigned i = 0; i < DJ_DEPTH; i++) begin
      logic after_head;
      logic before_tail;
      logic queued;
      after_head = JOB_PTR_W'(i) >= head_q;
      before_tail = JOB_PTR_W'(i) < tail_q;
      queued = (count_q == DJ_FREE_W'(DJ_DEPTH)) ||
          ((head_q <= tail_q) ? (after_head && before_tail) : (after_head || before_tail));
      if (queued && !(sent_q && (JOB_PTR_W'(i) == head_q))) begin
        child_hold_o = child_hold_o | jobs[i].child_ports;
      end
    end
  end

  // checks
  logic head_release;
  logic head_abort;
  logic head_outcome_abort;

  assign head_release = head_valid && (head.kind == DJ_RELEASE);
  assign head_abort = head_valid && (head.kind == DJ_ABORT);
  assign head_outcome_abort = head.outcome inside {OUT_ABORT_TIMEOUT, OUT_ABORT_LINK,
                                                   OUT_ABORT_REMOTE, OUT_ABORT_RECONFIG};

  `DDB_ASSERT(a_push_room, dj_valid_i |-> 32'(count_q) < DJ_DEPTH)
  `DDB_ASSERT(a_count_bound, 32'(count_q) <= DJ_DEPTH)
  `DDB_ASSERT(a_release_outcome, head_release |-> head.outcome == OUT_RELEASED)
  `DDB_ASSERT(a_abort_outcome, head_abort |-> head_outcome_abort)
  `DDB_ASSERT(a_written_head, written_q |-> head_valid)
  `DDB_ASSERT(a_sent_head, sent_q |-> head_valid && (head.kind == DJ_RELEASE))
  `DDB_ASSERT(a_bypass_alone, bypass |-> !pop)
  `DDB_ASSERT(a_rel_held, rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(rel_o))
  `DDB_ASSERT(a_abort_after_fold, rel_valid_o && head_abort |-> !fold_busy_i)
  `DDB_ASSERT_KNOWN(a_known_valid, {rel_valid_o, child_tx_valid_o})
  `DDB_ASSERT_KNOWN(a_known_free, dj_free_o)

endmodule
