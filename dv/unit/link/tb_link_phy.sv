module tb_link_phy
  import ddb_pkg::*;
#(
    parameter int unsigned MAX_DELAY = 64
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [PHY_W-1:0] tx_data_i,
    input  logic             tx_valid_i,
    output logic             tx_ready_o,
    output logic [PHY_W-1:0] rx_data_o,
    output logic             rx_valid_o,
    input  logic             up_send_i,
    input  logic             up_receive_i
);

  localparam int unsigned GROUP_LSB = FLIT_OPERAND_LO_W + SEQ_W + OP_W + EPOCH_W + 1;

  // knobs, set by the test
  int unsigned delay = 8;
  int unsigned ready_percent = 100;
  int unsigned corrupt_per_mille = 0;
  int unsigned drop_flit_per_mille = 0;
  int unsigned drop_beat_per_mille = 0;
  bit corrupt_all = 1'b0;
  bit drop_sequenced = 1'b0;
  bit corrupt_next_seq = 1'b0;
  bit corrupt_next_header = 1'b0;
  int unsigned stall_next_seq = 0;

  // what went over the wire, decoded from the transmitted beats
  int unsigned flits = 0;
  int unsigned corrupted = 0;
  int unsigned poisoned = 0;
  int unsigned seq_flits[16];
  int unsigned null_flits = 0;
  int unsigned nak_flits = 0;
  int unsigned train_flits = 0;
  flit_beat0_t last_header;
  flit_beat2_t last_tail;
  logic [PHY_W-1:0] last_mid;
  longint unsigned last_cycle = 0;

  function automatic logic [31:0] crc_bytes(logic [31:0] words[3]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int word = 0; word < 3; word++) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        crc = crc ^ 32'(words[word][8*byte_index+:8]);
        for (int step = 0; step < 8; step++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  logic [PHY_W-1:0] data_ring[MAX_DELAY];
  logic valid_ring[MAX_DELAY];
  longint unsigned cycle = 0;
  int unsigned position = 0;
  bit drop_flit = 1'b0;
  bit corrupt_flit = 1'b0;
  int unsigned corrupt_beat = 0;
  int unsigned corrupt_bit = 0;
  logic [PHY_W-1:0] words[3];
  logic ready_q;
  int unsigned stall = 0;
  bit header_hit = 1'b0;
  int unsigned header_bit = 0;
  bit sequenced_start;
  flit_beat0_t start_header;

  assign tx_ready_o = ready_q;

  always @(posedge clk_i or negedge rst_ni) begin
    logic [PHY_W-1:0] data;
    bit pass;
    int unsigned slot;
    if (!rst_ni) begin
      for (int index = 0; index < MAX_DELAY; index++) begin
        valid_ring[index] = 1'b0;
        data_ring[index]  = '0;
      end
      position = 0;
      ready_q <= 1'b0;
      rx_valid_o <= 1'b0;
      rx_data_o <= '0;
    end else begin
      cycle++;
      data = tx_data_i;
      pass = 1'b0;
      if (tx_valid_i && ready_q) begin
        if (position == 0) begin
          drop_flit = $urandom_range(999) < drop_flit_per_mille;
          corrupt_flit = corrupt_all || ($urandom_range(999) < corrupt_per_mille);
          corrupt_beat = $urandom_range(3);
          corrupt_bit = $urandom_range(31);
          start_header = flit_beat0_t'(tx_data_i);
          sequenced_start = start_header.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT};
          drop_flit = drop_flit || (drop_sequenced && sequenced_start);
          // a flipped group bit keeps the header in order, so only the crc can reject it
          header_hit = corrupt_next_header && sequenced_start;
          if (header_hit) begin
            corrupt_next_header = 1'b0;
            header_bit = GROUP_LSB + $urandom_range(FLIT_GROUP_W - 1);
            data[header_bit] = !data[header_bit];
          end
          if (sequenced_start && (stall_next_seq != 0)) begin
            stall = stall_next_seq;
            stall_next_seq = 0;
          end
        end
        if (position < 3) begin
          words[position] = tx_data_i;
        end else begin
          // a sequenced flit cut off by link-down carries the inverted crc
          last_header = flit_beat0_t'(words[FLIT_HEADER_BEAT]);
          if (crc_bytes(
                  words
              ) == ~tx_data_i &&
                  last_header.ftype inside {FLIT_ARRIVE, FLIT_RELEASE, FLIT_ABORT}) begin
            poisoned++;
          end else if (crc_bytes(words) != tx_data_i) begin
            $fatal(1, "%m: transmitted flit has a bad crc (%08x, expected %08x)", tx_data_i,
                   crc_bytes(words));
          end
          last_mid   = words[FLIT_MID_BEAT];
          last_tail  = flit_beat2_t'(words[FLIT_TAIL_BEAT]);
          last_cycle = cycle;
          flits++;
          unique case (last_header.ftype)
            FLIT_TRAIN: train_flits++;
            FLIT_NULL: null_flits++;
            FLIT_NAK: nak_flits++;
            default: seq_flits[last_header.seq]++;
          endcase
          if (corrupt_next_seq && (last_header.ftype inside {FLIT_ARRIVE, FLIT_RELEASE,
                                                              FLIT_ABORT})) begin
            corrupt_next_seq = 1'b0;
            corrupt_flit = 1'b1;
            corrupt_beat = 3;
          end
          if ((corrupt_flit || header_hit) && !drop_flit) begin
            corrupted++;
          end
          header_hit = 1'b0;
        end
        if (corrupt_flit && (position == corrupt_beat)) begin
          data[corrupt_bit] = !data[corrupt_bit];
        end
        pass = up_send_i && up_receive_i && !drop_flit &&
            !($urandom_range(999) < drop_beat_per_mille);
        position = (position + 1) % 4;
      end
      slot = 32'(cycle % MAX_DELAY);
      valid_ring[slot] = pass;
      data_ring[slot] = data;
      slot = 32'((cycle + 64'(MAX_DELAY) + 1 - 64'(delay)) % 64'(MAX_DELAY));
      rx_valid_o <= valid_ring[slot] && up_receive_i;
      rx_data_o <= valid_ring[slot] ? data_ring[slot] : $urandom;
      if (stall != 0) begin
        stall--;
        ready_q <= 1'b0;
      end else begin
        ready_q <= $urandom_range(99) < ready_percent;
      end
    end
  end

  task automatic clear_counts();
    flits = 0;
    corrupted = 0;
    poisoned = 0;
    null_flits = 0;
    nak_flits = 0;
    train_flits = 0;
    for (int index = 0; index < 16; index++) begin
      seq_flits[index] = 0;
    end
  endtask

  task automatic defaults();
    delay = 8;
    ready_percent = 100;
    corrupt_per_mille = 0;
    drop_flit_per_mille = 0;
    drop_beat_per_mille = 0;
    corrupt_all = 1'b0;
    drop_sequenced = 1'b0;
    corrupt_next_seq = 1'b0;
    corrupt_next_header = 1'b0;
    stall_next_seq = 0;
    stall = 0;
    clear_counts();
  endtask

endmodule
