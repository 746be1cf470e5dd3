module ddb_phy_model #(
  parameter int unsigned DELAY = 8
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // end a
  input  logic [31:0] a_tx_data_i,
  input  logic        a_tx_valid_i,
  output logic        a_tx_ready_o,
  output logic [31:0] a_rx_data_o,
  output logic        a_rx_valid_o,
  output logic        a_link_up_o,

  // end b
  input  logic [31:0] b_tx_data_i,
  input  logic        b_tx_valid_i,
  output logic        b_tx_ready_o,
  output logic [31:0] b_rx_data_o,
  output logic        b_rx_valid_o,
  output logic        b_link_up_o,

  // test controls
  input  logic        link_en_i,
  input  int unsigned skew_a_i,
  input  int unsigned skew_b_i,
  input  int unsigned corrupt_ab_i,
  input  int unsigned corrupt_ba_i,
  input  logic        toggle_ready_i,
  input  logic        stall_a_i,
  input  logic        stall_b_i,
  input  int          drop_ack_ab_i,
  input  int          drop_ack_ba_i,
  output int unsigned beats_ab_o,
  output int unsigned beats_ba_o,
  output int unsigned corrupted_ab_o,
  output int unsigned corrupted_ba_o,
  output int unsigned flits_ab_o,
  output int unsigned flits_ba_o,
  output int unsigned dropped_ab_o,
  output int unsigned dropped_ba_o,
  output int unsigned drop_missed_o,
  output int          last_seq_ab_o,
  output int          last_seq_ba_o,
  output int unsigned copies_ab_o,
  output int unsigned copies_ba_o,
  output int unsigned nulls_ab_o,
  output int unsigned nulls_ba_o,

  // single strike on the next sequenced flit
  input  logic        strike_ab_i,
  input  logic        strike_ba_i,
  input  int unsigned strike_beat_ab_i,
  input  int unsigned strike_beat_ba_i,
  input  logic [31:0] strike_mask_ab_i,
  input  logic [31:0] strike_mask_ba_i,
  output logic        struck_ab_o,
  output logic        struck_ba_o,
  output logic [31:0] struck_header_ab_o,
  output logic [31:0] struck_header_ba_o,
  output int unsigned strike_missed_ab_o,
  output int unsigned strike_missed_ba_o
);
  import ddb_pkg::*;

  // corrupt_*_i is a rate of one flit in N (0 never, 1 every flit). drop_ack_*_i >= 0 drops every flit of
  // that direction carrying that ack until the reverse direction has delivered the acknowledged flit twice,
  // and copies_*_o counts those deliveries. stall_*_i holds that end's ready low from the next cycle on,
  // whatever toggle_ready_i says, while its link-up stays as it is.
  localparam int unsigned HEADER_BEAT = FLIT_HEADER_BEAT;
  localparam int unsigned TAIL_BEAT = FLIT_TAIL_BEAT;
  localparam int unsigned CRC_BEAT = FLIT_BEATS - 1;

  typedef struct {
    logic        valid;
    logic [31:0] data;
    longint      index;
  } slot_t;

  typedef struct {
    slot_t       line[DELAY];
    logic [31:0] window[FLIT_BEATS];
    longint      sent;
    int unsigned until_hit;
    int unsigned rate;
    int          drop_ack;
    int          last_seq;
    int unsigned copies;
  } lane_t;

  lane_t       ab_q;
  lane_t       ba_q;
  int unsigned up_count_a_q;
  int unsigned up_count_b_q;
  logic        ready_a_q;
  logic        ready_b_q;

  // link-up per end, rising after its own skew, falling at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_count_a_q <= 0;
      up_count_b_q <= 0;
    end else if (!link_en_i) begin
      up_count_a_q <= 0;
      up_count_b_q <= 0;
    end else begin
      if (up_count_a_q <= skew_a_i) up_count_a_q <= up_count_a_q + 1;
      if (up_count_b_q <= skew_b_i) up_count_b_q <= up_count_b_q + 1;
    end
  end

  assign a_link_up_o = link_en_i && (up_count_a_q > skew_a_i);
  assign b_link_up_o = link_en_i && (up_count_b_q > skew_b_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_a_q <= 1'b1;
      ready_b_q <= 1'b1;
    end else begin
      ready_a_q <= !stall_a_i && (!toggle_ready_i || ($urandom % 4 != 0));
      ready_b_q <= !stall_b_i && (!toggle_ready_i || ($urandom % 4 != 0));
    end
  end

  assign a_tx_ready_o = ready_a_q;
  assign b_tx_ready_o = ready_b_q;

  // flit recognition

  function automatic logic [31:0] crc32(logic [31:0] beat0, logic [31:0] beat1, logic [31:0] beat2);
    logic [95:0] body = {beat2, beat1, beat0};
    logic [31:0] crc = '1;
    for (int i = 0; i < 96; i++) begin
      logic bit_in = body[i] ^ crc[0];
      crc = (crc >> 1) ^ (bit_in ? 32'hEDB8_8320 : 32'h0);
    end
    return ~crc;
  endfunction

  function automatic bit is_flit(logic [31:0] window[FLIT_BEATS]);
    return window[CRC_BEAT] == crc32(window[0], window[1], window[2]);
  endfunction

  // gap to the next corrupted flit, uniform over half to one and a half times the rate
  function automatic int unsigned next_gap(int unsigned rate);
    return $urandom_range(rate + rate / 2, (rate > 1) ? rate - rate / 2 : 1);
  endfunction

  // one direction for one cycle, flagging a flit whose last beat was sent in it
  function automatic void lane_step(inout lane_t lane, input logic send, input logic [31:0] data,
                                    input int unsigned rate, input int drop_ack, input int reverse_seq,
                                    input bit reverse_new, output bit flit, output bit hit, output bit drop,
                                    output bit missed);
    flit = 0;
    hit = 0;
    drop = 0;
    missed = 0;

    for (int i = DELAY - 1; i > 0; i--) lane.line[i] = lane.line[i-1];
    lane.line[0].valid = send;
    lane.line[0].data = data;
    lane.line[0].index = lane.sent;

    // a new rate restarts the draw, and a new drop target the copy count
    if (rate != lane.rate) begin
      lane.rate = rate;
      lane.until_hit = (rate > 0) ? $urandom_range(rate, 1) : 0;
    end
    if (drop_ack != lane.drop_ack) begin
      lane.drop_ack = drop_ack;
      if (drop_ack >= 0) lane.copies = 0;
    end
    if (reverse_new && reverse_seq == lane.drop_ack) lane.copies++;
    if (!send) return;

    for (int b = 0; b < FLIT_BEATS - 1; b++) lane.window[b] = lane.window[b+1];
    lane.window[CRC_BEAT] = data;
    lane.sent++;
    if (!is_flit(lane.window)) return;
    flit = 1;

    // a flit carrying the ack under test is taken out whole, so the receiver keeps its alignment
    begin
      flit_beat0_t hdr = lane.window[HEADER_BEAT];
      flit_beat2_t tail = lane.window[TAIL_BEAT];
      if (hdr.ftype != FLIT_TRAIN && lane.drop_ack >= 0 && int'(tail.ack) == lane.drop_ack && lane.copies < 2) begin
        drop = 1;
        for (longint k = lane.sent - FLIT_BEATS; k < lane.sent; k++) begin
          bit found = 0;
          for (int i = 0; i < DELAY; i++)
            if (lane.line[i].valid && lane.line[i].index == k) begin
              lane.line[i].valid = 1'b0;
              found = 1;
            end
          if (!found) missed = 1;
        end
        return;
      end
    end

    if (lane.rate == 0) return;
    lane.until_hit--;
    if (lane.until_hit > 0) return;
    lane.until_hit = next_gap(lane.rate);
    hit = 1;
    begin
      int candidates[$];
      int pick;
      for (int i = 0; i < DELAY; i++)
        if (lane.line[i].valid && lane.line[i].index >= lane.sent - FLIT_BEATS) candidates.push_back(i);
      pick = candidates[$urandom_range(candidates.size() - 1, 0)];
      lane.line[pick].data ^= 32'h1 << $urandom_range(31, 0);
    end
  endfunction

  // the sequence number of a sequenced flit that ended in this cycle, or -1
  function automatic int sequenced(lane_t lane, bit flit);
    flit_beat0_t hdr = lane.window[HEADER_BEAT];
    if (!flit || !(hdr.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT})) return -1;
    return int'(hdr.seq);
  endfunction

  function automatic bit null_flit(lane_t lane, bit flit);
    flit_beat0_t hdr = lane.window[HEADER_BEAT];
    return flit && hdr.ftype == FLIT_NULL;
  endfunction

  // a strike input held high corrupts one beat of the next sequenced flit, and struck stays high until the
  // input falls, which rearms it; a beat that has already left the line counts as missed and the strike waits
  function automatic bit strike_flit(inout lane_t lane, input int seq, input bit dropped, input int unsigned beat,
                                     input logic [31:0] mask, output bit missed);
    longint index = lane.sent - FLIT_BEATS + longint'(beat);
    missed = 0;
    if (seq < 0 || dropped || beat >= FLIT_BEATS) return 0;
    for (int i = 0; i < DELAY; i++)
      if (lane.line[i].valid && lane.line[i].index == index) begin
        lane.line[i].data ^= mask;
        return 1;
      end
    missed = 1;
    return 0;
  endfunction

  // fixed delay lines; a beat is lost when either end is down
  int ab_seq_q;
  int ba_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DELAY; i++) begin
        ab_q.line[i] <= '{valid: 1'b0, data: '0, index: 0};
        ba_q.line[i] <= '{valid: 1'b0, data: '0, index: 0};
      end
      for (int b = 0; b < FLIT_BEATS; b++) begin
        ab_q.window[b] <= '0;
        ba_q.window[b] <= '0;
      end
      ab_q.sent <= 0;
      ba_q.sent <= 0;
      ab_q.until_hit <= 0;
      ba_q.until_hit <= 0;
      ab_q.rate <= 0;
      ba_q.rate <= 0;
      ab_q.drop_ack <= -1;
      ba_q.drop_ack <= -1;
      ab_q.last_seq <= -1;
      ba_q.last_seq <= -1;
      ab_q.copies <= 0;
      ba_q.copies <= 0;
      ab_seq_q <= -1;
      ba_seq_q <= -1;
      beats_ab_o <= 0;
      beats_ba_o <= 0;
      corrupted_ab_o <= 0;
      corrupted_ba_o <= 0;
      flits_ab_o <= 0;
      flits_ba_o <= 0;
      dropped_ab_o <= 0;
      dropped_ba_o <= 0;
      drop_missed_o <= 0;
      nulls_ab_o <= 0;
      nulls_ba_o <= 0;
      strike_missed_ab_o <= 0;
      strike_missed_ba_o <= 0;
      struck_ab_o <= 1'b0;
      struck_ba_o <= 1'b0;
    end else begin
      lane_t ab_d;
      lane_t ba_d;
      logic  send_ab;
      logic  send_ba;
      bit flit_ab, hit_ab, drop_ab, missed_ab;
      bit flit_ba, hit_ba, drop_ba, missed_ba;
      int seq_ab;
      int seq_ba;
      bit strike_ab, strike_miss_ab;
      bit strike_ba, strike_miss_ba;
      // These locals are static, so an initializer would run once at time zero and carry the lanes from
      // before reset into every later cycle. They are assigned here in every cycle instead.
      ab_d = ab_q;
      ba_d = ba_q;
      strike_ab = 0;
      strike_ba = 0;
      strike_miss_ab = 0;
      strike_miss_ba = 0;
      send_ab = a_tx_valid_i && a_tx_ready_o && a_link_up_o && b_link_up_o;
      send_ba = b_tx_valid_i && b_tx_ready_o && a_link_up_o && b_link_up_o;

      // each lane counts the copies of the acknowledged flit that the reverse lane sent last cycle
      lane_step(ab_d, send_ab, a_tx_data_i, corrupt_ab_i, drop_ack_ab_i, ba_seq_q, ba_seq_q >= 0, flit_ab, hit_ab,
                drop_ab, missed_ab);
      lane_step(ba_d, send_ba, b_tx_data_i, corrupt_ba_i, drop_ack_ba_i, ab_seq_q, ab_seq_q >= 0, flit_ba, hit_ba,
                drop_ba, missed_ba);
      seq_ab = sequenced(ab_d, flit_ab);
      seq_ba = sequenced(ba_d, flit_ba);
      if (seq_ab >= 0) ab_d.last_seq = seq_ab;
      if (seq_ba >= 0) ba_d.last_seq = seq_ba;
      if (!strike_ab_i) struck_ab_o <= 1'b0;
      if (!strike_ba_i) struck_ba_o <= 1'b0;
      if (strike_ab_i && !struck_ab_o) begin
        strike_ab = strike_flit(ab_d, seq_ab, drop_ab, strike_beat_ab_i, strike_mask_ab_i, strike_miss_ab);
        if (strike_ab) begin
          struck_ab_o <= 1'b1;
          struck_header_ab_o <= ab_d.window[HEADER_BEAT];
        end
      end
      if (strike_ba_i && !struck_ba_o) begin
        strike_ba = strike_flit(ba_d, seq_ba, drop_ba, strike_beat_ba_i, strike_mask_ba_i, strike_miss_ba);
        if (strike_ba) begin
          struck_ba_o <= 1'b1;
          struck_header_ba_o <= ba_d.window[HEADER_BEAT];
        end
      end
      ab_q <= ab_d;
      ba_q <= ba_d;
      ab_seq_q <= drop_ab ? -1 : seq_ab;
      ba_seq_q <= drop_ba ? -1 : seq_ba;

      beats_ab_o <= beats_ab_o + send_ab;
      beats_ba_o <= beats_ba_o + send_ba;
      flits_ab_o <= flits_ab_o + flit_ab;
      flits_ba_o <= flits_ba_o + flit_ba;
      nulls_ab_o <= nulls_ab_o + null_flit(ab_d, flit_ab && !drop_ab);
      nulls_ba_o <= nulls_ba_o + null_flit(ba_d, flit_ba && !drop_ba);
      corrupted_ab_o <= corrupted_ab_o + hit_ab + strike_ab;
      corrupted_ba_o <= corrupted_ba_o + hit_ba + strike_ba;
      strike_missed_ab_o <= strike_missed_ab_o + strike_miss_ab;
      strike_missed_ba_o <= strike_missed_ba_o + strike_miss_ba;
      dropped_ab_o <= dropped_ab_o + drop_ab;
      dropped_ba_o <= dropped_ba_o + drop_ba;
      drop_missed_o <= drop_missed_o + missed_ab + missed_ba;
    end
  end

  assign b_rx_valid_o = ab_q.line[DELAY-1].valid && b_link_up_o;
  assign b_rx_data_o = ab_q.line[DELAY-1].data;
  assign a_rx_valid_o = ba_q.line[DELAY-1].valid && a_link_up_o;
  assign a_rx_data_o = ba_q.line[DELAY-1].data;
  assign last_seq_ab_o = ab_q.last_seq;
  assign last_seq_ba_o = ba_q.last_seq;
  assign copies_ab_o = ab_q.copies;
  assign copies_ba_o = ba_q.copies;

endmodule
