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
    input logic [  DATA_W-1:0] park_operand_i,

    // engine decision
    input logic          dec_valid_i,
    input arr_decision_t dec_i,

    // episode release or abort
    input logic            rel_valid_i,
    input member_release_t rel_i,

    // register read
    input  logic                          read_valid_i,
    input  logic           [MEMBER_W-1:0] read_member_i,
    output logic           [  DATA_W-1:0] read_result_o,
    output member_status_t                read_status_o,

    output logic [NUM_MEMBERS-1:0]              pending_o,
    output logic [NUM_MEMBERS-1:0]              counted_o,
    output logic [NUM_MEMBERS-1:0][GROUP_W-1:0] group_o,
    output logic [NUM_MEMBERS-1:0]              wake_o
);

  typedef struct packed {
    logic                pending;
    logic                counted;
    logic                waiting;
    logic                wake;
    logic [TENANT_W-1:0] tenant;
    outcome_e            outcome;
    logic [GROUP_W-1:0]  group;
    logic [EPOCH_W-1:0]  epoch;
    logic                sense;
  } member_t;

  member_t [NUM_MEMBERS-1:0] member_d;
  member_t [NUM_MEMBERS-1:0] member_q;
  logic [NUM_MEMBERS-1:0][DATA_W-1:0] result_d;
  logic [NUM_MEMBERS-1:0][DATA_W-1:0] result_q;
  logic [NUM_MEMBERS-1:0] result_en;

  logic [NUM_MEMBERS-1:0] park_hit;
  logic [NUM_MEMBERS-1:0] dec_hit;
  logic [NUM_MEMBERS-1:0] rel_hit;
  logic [NUM_MEMBERS-1:0] read_clear;
  logic rel_released;
  logic [MEMBER_W-1:0] dec_member;

  assign dec_member = dec_i.member[MEMBER_W-1:0];

  // the response slot of a decision is the port's business
  logic unused_dec_tag;
  assign unused_dec_tag = ^dec_i.tag;
  assign rel_released   = rel_i.outcome == OUT_RELEASED;

  // per-member match
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      park_hit[m] = park_valid_i && (park_member_i == MEMBER_W'(m));
      dec_hit[m] = dec_valid_i && (dec_member == MEMBER_W'(m));
      rel_hit[m] = rel_valid_i && member_q[m].counted && (member_q[m].group == rel_i.group) &&
          (member_q[m].epoch == rel_i.epoch) &&
          (!rel_i.match_sense || (member_q[m].sense == rel_i.sense));
      read_clear[m] = read_valid_i && (read_member_i == MEMBER_W'(m));
    end
  end

  // next member state
  // park needs an idle member while decisions and releases need a pending one, so at most
  // one of them hits a member in any cycle. A raised wake line implies an idle member, so a
  // read clears it only when the value it returns shows the outcome.
  always_comb begin
    member_d = member_q;
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      if (read_clear[m]) begin
        member_d[m].wake = 1'b0;
      end

      if (park_hit[m]) begin
        member_d[m].pending = 1'b1;
        member_d[m].counted = 1'b0;
        member_d[m].waiting = park_waiting_i;
        member_d[m].wake = 1'b0;
        member_d[m].tenant = park_tenant_i;
        member_d[m].outcome = OUT_NONE;
        member_d[m].group = park_group_i;
      end

      if (dec_hit[m]) begin
        if (dec_i.counted) begin
          member_d[m].counted = 1'b1;
          member_d[m].group   = dec_i.group;
          member_d[m].epoch   = dec_i.epoch;
          member_d[m].sense   = dec_i.sense;
        end else begin
          member_d[m].pending = 1'b0;
          member_d[m].outcome = dec_i.outcome;
        end
      end

      if (rel_hit[m]) begin
        member_d[m].pending = 1'b0;
        member_d[m].counted = 1'b0;
        member_d[m].outcome = rel_i.outcome;
        member_d[m].wake = member_q[m].waiting;
      end
    end
  end

  // result registers
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      result_en[m] = park_hit[m] || (rel_hit[m] && rel_released);
      result_d[m]  = park_hit[m] ? park_operand_i : rel_i.result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
    end else begin
      member_q <= member_d;
    end
  end

  // result registers hold data only, so they are left without reset to save area
  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      if (result_en[m]) begin
        result_q[m] <= result_d[m];
      end
    end
  end

  // read port
  always_comb begin
    read_result_o = result_q[read_member_i];
    read_status_o = '0;
    read_status_o.tenant = member_q[read_member_i].tenant;
    read_status_o.wake = member_q[read_member_i].wake;
    read_status_o.waiting = member_q[read_member_i].waiting;
    read_status_o.counted = member_q[read_member_i].counted;
    read_status_o.pending = member_q[read_member_i].pending;
    read_status_o.outcome = member_q[read_member_i].outcome;
    read_status_o.sense = member_q[read_member_i].sense;
    read_status_o.epoch = member_q[read_member_i].epoch;
    read_status_o.group = FLIT_GROUP_W'(member_q[read_member_i].group);
  end

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      pending_o[m] = member_q[m].pending;
      counted_o[m] = member_q[m].counted;
      group_o[m] = member_q[m].group;
      wake_o[m] = member_q[m].wake;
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
  `DDB_ASSERT(a_rel_dec, (rel_hit & dec_hit) == '0)
  `DDB_ASSERT_KNOWN(a_known_wake, wake_o)

endmodule
