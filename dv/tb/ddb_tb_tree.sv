module ddb_tb_tree #(
  parameter int NUM_HUBS = 5,
  parameter int NUM_LINKS = 5,
  parameter int LINK_PARENT[NUM_LINKS] = '{default: 0},
  parameter int LINK_PARENT_PORT[NUM_LINKS] = '{default: 0},
  parameter int LINK_CHILD[NUM_LINKS] = '{default: 0},
  parameter int LINK_CHILD_PORT[NUM_LINKS] = '{default: 0},
  parameter int PHY_DELAY = 8
) (
  input logic clk_i,
  input logic rst_ni
);
  import ddb_pkg::*;

  function automatic int link_at(int h, int p);
    for (int l = 0; l < NUM_LINKS; l++)
      if ((LINK_PARENT[l] == h && LINK_PARENT_PORT[l] == p) || (LINK_CHILD[l] == h && LINK_CHILD_PORT[l] == p))
        return l;
    return -1;
  endfunction

  logic [NUM_PORTS-1:0][31:0] tx_data [NUM_HUBS];
  logic [NUM_PORTS-1:0]       tx_valid[NUM_HUBS];
  logic [NUM_PORTS-1:0]       tx_ready[NUM_HUBS];
  logic [NUM_PORTS-1:0][31:0] rx_data [NUM_HUBS];
  logic [NUM_PORTS-1:0]       rx_valid[NUM_HUBS];
  logic [NUM_PORTS-1:0]       link_up [NUM_HUBS];

  // link controls, driven by the tests
  logic        link_en   [NUM_LINKS];
  int unsigned skew_a    [NUM_LINKS];
  int unsigned skew_b    [NUM_LINKS];
  int unsigned corrupt_ab[NUM_LINKS];
  int unsigned corrupt_ba[NUM_LINKS];
  logic        toggle    [NUM_LINKS];
  logic        stall_a   [NUM_LINKS];
  logic        stall_b   [NUM_LINKS];
  int unsigned beats_ab  [NUM_LINKS];
  int unsigned beats_ba  [NUM_LINKS];
  int unsigned hits_ab   [NUM_LINKS];
  int unsigned hits_ba   [NUM_LINKS];
  int          drop_ack_ab[NUM_LINKS];
  int          drop_ack_ba[NUM_LINKS];
  int unsigned flits_ab  [NUM_LINKS];
  int unsigned flits_ba  [NUM_LINKS];
  int unsigned dropped_ab[NUM_LINKS];
  int unsigned dropped_ba[NUM_LINKS];
  int unsigned drop_missed[NUM_LINKS];
  int          last_seq_ab[NUM_LINKS];
  int          last_seq_ba[NUM_LINKS];
  int unsigned copies_ab [NUM_LINKS];
  int unsigned copies_ba [NUM_LINKS];
  int unsigned nulls_ab  [NUM_LINKS];
  int unsigned nulls_ba  [NUM_LINKS];
  logic        strike_ab [NUM_LINKS];
  logic        strike_ba [NUM_LINKS];
  int unsigned strike_beat_ab[NUM_LINKS];
  int unsigned strike_beat_ba[NUM_LINKS];
  logic [31:0] strike_mask_ab[NUM_LINKS];
  logic [31:0] strike_mask_ba[NUM_LINKS];
  logic        struck_ab [NUM_LINKS];
  logic        struck_ba [NUM_LINKS];
  logic [31:0] struck_header_ab[NUM_LINKS];
  logic [31:0] struck_header_ba[NUM_LINKS];
  int unsigned strike_missed_ab[NUM_LINKS];
  int unsigned strike_missed_ba[NUM_LINKS];

  logic        a_ready  [NUM_LINKS];
  logic [31:0] a_rx_data[NUM_LINKS];
  logic        a_rx_valid[NUM_LINKS];
  logic        a_up     [NUM_LINKS];
  logic        b_ready  [NUM_LINKS];
  logic [31:0] b_rx_data[NUM_LINKS];
  logic        b_rx_valid[NUM_LINKS];
  logic        b_up     [NUM_LINKS];

  // reset of one hub alone, on top of the common reset
  logic        hub_rst_n[NUM_HUBS];

  // each hub hands its interfaces over in a small object, because an array of virtual interfaces
  // in a module does not build
  for (genvar h = 0; h < NUM_HUBS; h++) begin : g_hub
    initial begin
      ddb_tb_pkg::ddb_hub_ports ports = new(h, u_hub.axi, u_hub.lite);
      ddb_tb_pkg::hub_ports.push_back(ports);
    end

    ddb_tb_hub u_hub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni && hub_rst_n[h]),
      .phy_tx_data_o (tx_data[h]),
      .phy_tx_valid_o(tx_valid[h]),
      .phy_tx_ready_i(tx_ready[h]),
      .phy_rx_data_i (rx_data[h]),
      .phy_rx_valid_i(rx_valid[h]),
      .phy_link_up_i (link_up[h])
    );

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      localparam int L = link_at(h, p);
      if (L < 0) begin : g_open
        assign tx_ready[h][p] = 1'b1;
        assign rx_data[h][p] = '0;
        assign rx_valid[h][p] = 1'b0;
        assign link_up[h][p] = 1'b0;
      end else if (LINK_PARENT[L] == h) begin : g_parent_end
        assign tx_ready[h][p] = a_ready[L];
        assign rx_data[h][p] = a_rx_data[L];
        assign rx_valid[h][p] = a_rx_valid[L];
        assign link_up[h][p] = a_up[L];
      end else begin : g_child_end
        assign tx_ready[h][p] = b_ready[L];
        assign rx_data[h][p] = b_rx_data[L];
        assign rx_valid[h][p] = b_rx_valid[L];
        assign link_up[h][p] = b_up[L];
      end
    end
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    ddb_phy_model #(
      .DELAY(PHY_DELAY)
    ) u_phy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .a_tx_data_i   (tx_data[LINK_PARENT[l]][LINK_PARENT_PORT[l]]),
      .a_tx_valid_i  (tx_valid[LINK_PARENT[l]][LINK_PARENT_PORT[l]]),
      .a_tx_ready_o  (a_ready[l]),
      .a_rx_data_o   (a_rx_data[l]),
      .a_rx_valid_o  (a_rx_valid[l]),
      .a_link_up_o   (a_up[l]),
      .b_tx_data_i   (tx_data[LINK_CHILD[l]][LINK_CHILD_PORT[l]]),
      .b_tx_valid_i  (tx_valid[LINK_CHILD[l]][LINK_CHILD_PORT[l]]),
      .b_tx_ready_o  (b_ready[l]),
      .b_rx_data_o   (b_rx_data[l]),
      .b_rx_valid_o  (b_rx_valid[l]),
      .b_link_up_o   (b_up[l]),
      .link_en_i     (link_en[l]),
      .skew_a_i      (skew_a[l]),
      .skew_b_i      (skew_b[l]),
      .corrupt_ab_i  (corrupt_ab[l]),
      .corrupt_ba_i  (corrupt_ba[l]),
      .toggle_ready_i(toggle[l]),
      .stall_a_i     (stall_a[l]),
      .stall_b_i     (stall_b[l]),
      .beats_ab_o    (beats_ab[l]),
      .beats_ba_o    (beats_ba[l]),
      .corrupted_ab_o(hits_ab[l]),
      .corrupted_ba_o(hits_ba[l]),
      .drop_ack_ab_i (drop_ack_ab[l]),
      .drop_ack_ba_i (drop_ack_ba[l]),
      .flits_ab_o    (flits_ab[l]),
      .flits_ba_o    (flits_ba[l]),
      .dropped_ab_o  (dropped_ab[l]),
      .dropped_ba_o  (dropped_ba[l]),
      .drop_missed_o (drop_missed[l]),
      .last_seq_ab_o (last_seq_ab[l]),
      .last_seq_ba_o (last_seq_ba[l]),
      .copies_ab_o   (copies_ab[l]),
      .copies_ba_o   (copies_ba[l]),
      .nulls_ab_o    (nulls_ab[l]),
      .nulls_ba_o    (nulls_ba[l]),
      .strike_ab_i   (strike_ab[l]),
      .strike_ba_i   (strike_ba[l]),
      .strike_beat_ab_i(strike_beat_ab[l]),
      .strike_beat_ba_i(strike_beat_ba[l]),
      .strike_mask_ab_i(strike_mask_ab[l]),
      .strike_mask_ba_i(strike_mask_ba[l]),
      .struck_ab_o   (struck_ab[l]),
      .struck_ba_o   (struck_ba[l]),
      .struck_header_ab_o(struck_header_ab[l]),
      .struck_header_ba_o(struck_header_ba[l]),
      .strike_missed_ab_o(strike_missed_ab[l]),
      .strike_missed_ba_o(strike_missed_ba[l])
    );
  end

  function automatic void links_default();
    for (int h = 0; h < NUM_HUBS; h++) hub_rst_n[h] = 1'b1;
    for (int l = 0; l < NUM_LINKS; l++) begin
      link_en[l] = 1'b1;
      skew_a[l] = 0;
      skew_b[l] = 0;
      corrupt_ab[l] = 0;
      corrupt_ba[l] = 0;
      toggle[l] = 1'b0;
      stall_a[l] = 1'b0;
      stall_b[l] = 1'b0;
      drop_ack_ab[l] = -1;
      drop_ack_ba[l] = -1;
      strike_ab[l] = 1'b0;
      strike_ba[l] = 1'b0;
      strike_beat_ab[l] = 0;
      strike_beat_ba[l] = 0;
      strike_mask_ab[l] = '0;
      strike_mask_ba[l] = '0;
    end
  endfunction

endmodule
