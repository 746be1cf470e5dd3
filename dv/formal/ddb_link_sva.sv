module ddb_link_sva
  import ddb_pkg::*;
(
    input logic        clk_i,
    input logic        tx_rst_ni,
    input logic        rx_rst_ni,
    input logic        tx_valid_i,
    input logic        tx_ready_i,
    input msg_t        tx_msg_i,
    input link_state_e tx_state_i,
    input logic        rx_valid_i,
    input logic        rx_pop_i,
    input msg_t        rx_msg_i,
    input link_state_e rx_state_i
);

  `include "ddb_assert.svh"

  typedef struct {
    int unsigned session;
    msg_t        msg;
  } sent_t;

  logic        rst_ni;
  logic        tx_active;
  logic        rx_active;
  logic        tx_active_q;
  logic        rx_active_q;
  logic        accept;
  logic        pop;
  int unsigned tx_session_q;
  int unsigned live_from_q;
  sent_t       sent_q       [$];
  logic        head_valid;
  msg_t        head_msg;

  // of the operator the link carries only the fold format
  function automatic msg_t carried(msg_t msg);
    msg_t value;
    value = msg;
    value.op = fold_op(op_fold_fmt(msg.op));
    return value;
  endfunction

  // checks run while the receiving end is out of reset
  assign rst_ni = rx_rst_ni;

  assign tx_active = tx_rst_ni && (tx_state_i == LINK_ACTIVE);
  assign rx_active = rx_rst_ni && (rx_state_i == LINK_ACTIVE);
  assign accept = tx_valid_i && tx_ready_i && tx_active;
  assign pop = rx_valid_i && rx_pop_i;

  always_comb begin
    head_valid = 1'b0;
    head_msg   = '0;
    foreach (sent_q[index]) begin
      if (!head_valid && (sent_q[index].session >= live_from_q)) begin
        head_valid = 1'b1;
        head_msg   = sent_q[index].msg;
      end
    end
  end

  // Messages still queued when the receiving end goes down are lost by design, and so are those
  // the sender takes before it notices, so both are retired here. The scoreboard starts from its
  // initial values, so it is a plain always block.
  always @(posedge clk_i) begin
    tx_active_q <= tx_active;
    rx_active_q <= rx_active;

    if (tx_active_q && !tx_active) begin
      tx_session_q <= tx_session_q + 1;
    end
    if (rx_active_q && !rx_active) begin
      live_from_q <= tx_active ? tx_session_q + 1 : tx_session_q;
    end

    while ((sent_q.size() != 0) && (sent_q[0].session < live_from_q)) begin
      void'(sent_q.pop_front());
    end
    if (pop && (sent_q.size() != 0)) begin
      void'(sent_q.pop_front());
    end
    if (accept) begin
      sent_q.push_back('{session: tx_session_q, msg: carried(tx_msg_i)});
    end
  end

  initial begin
    tx_session_q = 0;
    live_from_q  = 0;
    tx_active_q  = 1'b0;
    rx_active_q  = 1'b0;
  end

  // delivery in order, each message once
  `DDB_ASSERT(p_link_pop_was_sent, pop |-> head_valid)
  `DDB_ASSERT(p_link_in_order, (pop && head_valid) |-> (rx_msg_i == head_msg))
  `DDB_ASSERT(p_link_rx_only_active, rx_valid_i |-> rx_active)
  `DDB_ASSERT(p_link_head_held, (rx_valid_i && !rx_pop_i) |=> (!rx_active || (rx_valid_i && $stable
                                (rx_msg_i))))
  `DDB_COVER(c_link_delivered, pop)

endmodule
