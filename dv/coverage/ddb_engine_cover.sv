module ddb_engine_cover
  import ddb_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input event_t                      ev_i,
    input logic                        s1_valid_i,
    input logic                        s1_forward_i,
    input logic                        s2_valid_i,
    input entry_t                      s2_entry_i,
    input logic                        s3_write_i,
    input logic                        s3_arrival_i,
    input logic                        s3_timeout_i,
    input entry_t                      s3_entry_i,
    input logic          [EPOCH_W-1:0] s3_epoch_i,
    input logic                        s3_sense_i,
    input logic          [ TICK_W-1:0] tick_i,
    input logic                        arr_dec_valid_i,
    input arr_decision_t               arr_dec_i
);

  `include "ddb_assert.svh"

  // writes leaving the engine, told apart by the entry they write
  logic release_write;
  logic complete_write;
  logic [TICK_W-1:0] since_deadline;
  logic expired_s2;
  logic arrival_forwarded;
  logic arrival_on_release;
  logic last_source_s2;

  assign release_write = s3_write_i && (s3_entry_i.state == GS_ACTIVE) &&
      (s3_entry_i.epoch == s3_epoch_i) && (s3_entry_i.sense != s3_sense_i);
  assign complete_write = s3_arrival_i && arr_dec_i.counted &&
      ((s3_entry_i.counter == '0) || (s3_entry_i.sense != s3_sense_i));

  assign since_deadline = tick_i - s2_entry_i.deadline;
  assign expired_s2 = s2_valid_i && s2_entry_i.armed && !since_deadline[TICK_W-1];

  assign arrival_forwarded = s1_valid_i && s1_forward_i && (ev_i.kind == EV_ARRIVE);
  assign arrival_on_release = arrival_forwarded && release_write;
  assign last_source_s2 = s2_valid_i && (s2_entry_i.counter == COUNT_W'(1));

  // the next episode's arrival reads the entry that the release is writing
  `DDB_COVER(c_arrival_after_release, arr_dec_valid_i && arr_dec_i.counted && $past
             (arrival_on_release, 2))

  // the last arrival is counted after the deadline has passed but before the check
  `DDB_COVER(c_completion_past_deadline, complete_write && $past(expired_s2))

  // the last arrival reads the entry that the timeout abort is writing
  `DDB_COVER(c_arrival_behind_timeout, arrival_forwarded && s3_timeout_i && $past(last_source_s2))

endmodule
