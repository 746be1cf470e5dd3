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

    // fold sequencer node value
    input logic                fold_write_valid_i,
    input logic [MEMBER_W-1:0] fold_write_member_i,
    input logic [  DATA_W-1:0] fold_write_result_i,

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

  logic [NUM_MEMBERS-1:0] park_hit;
  logic [NUM_MEMBERS-1:0] dec_hit;
  logic [NUM_MEMBERS-1:0] rel_hit;
  logic [NUM_MEMBERS-1:0] read_hit;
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
      read_hit[m] = read_member_i == MEMBER_W'(m);
    end
  end

  // next member state
  // park needs an idle member while decisions and releases need a pending one, so at most
  // one of them hits a member in any cycle. A raised wake line implies an idle member, so a
  // read clears it only when the value it returns shows the outcome. A counted decision
  // leaves the group alone because it always names the group of the parked arrival.
  always_comb begin
    member_d = member_q;
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      if (read_valid_i && read_hit[m]) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
    end else begin
      member_q <= member_d;
    end
  end

  // result write stage
  // Writes land in the result registers one cycle after the park or release that makes them,
  // and reads take the staged value meanwhile. Parks and releases can meet in one cycle, so
  // writes of one member and episode results have a bus each and every result bit picks one
  // of them or itself. A park cannot wait without showing on the W channel and the fold's
  // adder cannot stall, so fold node values share the release bus and the fan-out yields it.
  logic [NUM_MEMBERS-1:0] single_sel_d;
  logic [NUM_MEMBERS-1:0] single_sel_q;
  logic [NUM_MEMBERS-1:0] release_sel_d;
  logic [NUM_MEMBERS-1:0] release_sel_q;
  logic [NUM_MEMBERS-1:0] hold_sel_d;
  logic [NUM_MEMBERS-1:0] hold_sel_q;
  logic [DATA_W-1:0] single_data_q;
  logic [DATA_W-1:0] release_data_q;

  logic [NUM_MEMBERS-1:0] fold_hit;
  logic rel_write;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      fold_hit[m] = fold_write_valid_i && (fold_write_member_i == MEMBER_W'(m));
    end
  end

  assign rel_write = rel_valid_i && rel_released;
  assign single_sel_d = park_hit;
  assign release_sel_d = fold_write_valid_i ? fold_hit : (rel_write ? rel_hit : '0);
  assign hold_sel_d    = ~(single_sel_d | release_sel_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_sel_q  <= '0;
      release_sel_q <= '0;
      hold_sel_q    <= '1;
    end else begin
      single_sel_q  <= single_sel_d;
      release_sel_q <= release_sel_d;
      hold_sel_q    <= hold_sel_d;
    end
  end

  // loaded every cycle, the selects mark the cycle that counts
  always_ff @(posedge clk_i) begin
    single_data_q  <= park_operand_i;
    release_data_q <= fold_write_valid_i ? fold_write_result_i : rel_i.result;
  end

  // result registers hold data only, so they are left without reset to save area
  logic [NUM_MEMBERS-1:0][DATA_W-1:0] result_d;
  logic [NUM_MEMBERS-1:0][DATA_W-1:0] result_q;

  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      result_d[m] = ({DATA_W{single_sel_q[m]}} & single_data_q) |
          ({DATA_W{release_sel_q[m]}} & release_data_q) | ({DATA_W{hold_sel_q[m]}} & result_q[m]);
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  // read port
  logic [DATA_W-1:0] read_stored;
  logic read_single;
  logic read_release;
  member_t read_entry;

  always_comb begin
    read_stored  = '0;
    read_entry   = '0;
    read_single  = 1'b0;
    read_release = 1'b0;
    for (int unsigned m = 0; m < NUM_MEMBERS; m++) begin
      read_stored  = read_stored | ({DATA_W{read_hit[m]}} & result_q[m]);
      read_entry   = read_entry | ({$bits(member_t) {read_hit[m]}} & member_q[m]);
      read_single  = read_single | (read_hit[m] && single_sel_q[m]);
      read_release = read_release | (read_hit[m] && release_sel_q[m]);
    end
  end

  always_comb begin
    if (read_single) begin
      read_result_o = single_data_q;
    end else if (read_release) begin
      read_result_o = release_data_q;
    end else begin
      read_result_o = read_stored;
    end
  end

  always_comb begin
    read_status_o = '0;
    read_status_o.tenant = read_entry.tenant;
    read_status_o.wake = read_entry.wake;
    read_status_o.waiting = read_entry.waiting;
    read_status_o.counted = read_entry.counted;
    read_status_o.pending = read_entry.pending;
    read_status_o.outcome = read_entry.outcome;
    read_status_o.sense = read_entry.sense;
    read_status_o.epoch = read_entry.epoch;
    read_status_o.group = FLIT_GROUP_W'(read_entry.group);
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

  // result write stage
  `DDB_ASSERT(a_write_one_hot, (single_sel_q & release_sel_q) == '0)
  `DDB_ASSERT(a_fold_bus, fold_write_valid_i |-> !rel_write)
  `DDB_ASSERT(a_fold_counted, fold_write_valid_i |-> counted_o[fold_write_member_i])
  `DDB_ASSERT_KNOWN(a_known_write, {single_sel_q, release_sel_q, hold_sel_q})

endmodule
