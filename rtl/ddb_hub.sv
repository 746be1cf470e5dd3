`include "ddb_assert.svh"

module ddb_hub
  import ddb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // arrival slave
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [  AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [           7:0] s_axi_awlen_i,
    input  logic [           2:0] s_axi_awsize_i,
    input  logic [           1:0] s_axi_awburst_i,
    input  logic [AXI_USER_W-1:0] s_axi_awuser_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [  AXI_ID_W-1:0] s_axi_bid_o,
    output logic [           1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [  AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [           7:0] s_axi_arlen_i,
    input  logic [           2:0] s_axi_arsize_i,
    input  logic [           1:0] s_axi_arburst_i,
    input  logic [AXI_USER_W-1:0] s_axi_aruser_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [  AXI_ID_W-1:0] s_axi_rid_o,
    output logic [AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,

    // configuration slave
    input  logic                     cfg_awvalid_i,
    output logic                     cfg_awready_o,
    input  logic [  LITE_ADDR_W-1:0] cfg_awaddr_i,
    input  logic                     cfg_wvalid_i,
    output logic                     cfg_wready_o,
    input  logic [  LITE_DATA_W-1:0] cfg_wdata_i,
    input  logic [LITE_DATA_W/8-1:0] cfg_wstrb_i,
    output logic                     cfg_bvalid_o,
    input  logic                     cfg_bready_i,
    output logic [              1:0] cfg_bresp_o,
    input  logic                     cfg_arvalid_i,
    output logic                     cfg_arready_o,
    input  logic [  LITE_ADDR_W-1:0] cfg_araddr_i,
    output logic                     cfg_rvalid_o,
    input  logic                     cfg_rready_i,
    output logic [  LITE_DATA_W-1:0] cfg_rdata_o,
    output logic [              1:0] cfg_rresp_o,

    // cores
    output logic [NUM_MEMBERS-1:0] wake_o,
    output logic                   irq_o,

    // die-to-die PHY
    output logic [NUM_PORTS-1:0][PHY_W-1:0] phy_tx_data_o,
    output logic [NUM_PORTS-1:0]            phy_tx_valid_o,
    input  logic [NUM_PORTS-1:0]            phy_tx_ready_i,
    input  logic [NUM_PORTS-1:0][PHY_W-1:0] phy_rx_data_i,
    input  logic [NUM_PORTS-1:0]            phy_rx_valid_i,
    input  logic [NUM_PORTS-1:0]            phy_link_up_i
);

  logic rst_n;

  // arrivals
  logic arr_ev_valid;
  event_t arr_ev;
  logic arr_ev_pop;
  logic arr_dec_valid;
  arr_decision_t arr_dec;
  logic mark_valid;
  logic [GROUP_W-1:0] mark_group;
  logic rel_valid;
  logic rel_ready;
  logic [NUM_MEMBERS-1:0] rel_members;
  member_release_t rel;

  // result and fold table
  logic res_rd_valid;
  logic res_rd_ready;
  logic [RESULT_ROW_W-1:0] res_rd_row;
  logic res_wr_valid;
  logic res_wr_ready;
  logic [RESULT_ROW_W-1:0] res_wr_row;
  logic [DATA_W-1:0] table_rd_data;

  // group commands
  logic csr_cmd_valid;
  event_t csr_cmd_ev;
  logic csr_cmd_pop;
  logic csr_resp_valid;
  cmd_resp_t csr_resp;
  logic cmd_valid;
  event_t cmd_ev;
  logic cmd_pop;
  logic cmd_resp_valid;
  cmd_resp_t cmd_resp;
  logic drain_busy;
  logic quiesce_full;

  // timeout scan and link-fault sweep
  logic [PRESCALE_W-1:0] prescale;
  logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout;
  logic [TICK_W-1:0] tick;
  logic check_valid;
  logic [GROUP_W-1:0] check_group;
  logic check_pop;
  logic sweep_valid;
  logic [GROUP_W-1:0] sweep_group;
  logic sweep_pop;
  logic [NUM_PORTS-1:0] port_fault;
  logic sweep_busy;

  // engine
  logic init_done;
  logic engine_up_valid;
  msg_t engine_up_msg;
  logic engine_dj_valid;
  down_job_t engine_dj;
  logic up_valid;
  msg_t up_msg;
  logic dj_valid;
  down_job_t dj;
  logic [DJ_FREE_W-1:0] dj_free;
  logic [SLOT_W-1:0] up_free;
  logic stale;
  logic proto_err;
  logic timeout_abort;
  logic route;
  logic route_write;
  logic route_value;
  logic failover;
  logic route_lost;

  // fold sequencer
  logic fold_job_valid;
  fold_job_t fold_job;
  logic [FOLD_ITEM_FREE_W-1:0] fold_item_free;
  logic [FOLD_DONE_FREE_W-1:0] fold_done_free;
  logic [FOLD_DONE-1:0] fold_done_busy;
  logic [FOLD_DONE-1:0][GROUP_W-1:0] fold_done_group;
  logic [GROUP_W-1:0] fanout_fold_group;
  logic fanout_fold_busy;
  logic [GROUP_W-1:0] drain_fold_group;
  logic drain_fold_busy;
  logic fold_rd_valid;
  logic fold_rd_ready;
  logic [MEMBER_W-1:0] fold_rd_member;
  logic fold_wr_valid;
  logic fold_wr_ready;
  logic [MEMBER_W-1:0] fold_wr_member;
  logic [DATA_W-1:0] fold_wr_data;
  logic fold_up_valid;
  msg_t fold_up_msg;
  logic fold_dj_valid;
  down_job_t fold_dj;
  logic fold_retire_up;
  logic fold_retire_dj;
  logic fold_out_ready;

  // links
  link_cfg_t [NUM_PORTS-1:0] csr_link_cfg;
  link_cfg_t [NUM_PORTS-1:0] link_cfg;
  link_timing_t link_timing;
  logic [NUM_PORTS-1:0] link_retrain;
  link_status_t [NUM_PORTS-1:0] link_status;
  logic [NUM_PORTS-1:0] link_down;
  logic [NUM_PORTS-1:0] link_active;
  logic [NUM_PORTS-1:0] tx_valid;
  msg_t [NUM_PORTS-1:0] tx_msg;
  logic [NUM_PORTS-1:0] tx_ready;
  logic [NUM_PORTS-1:0][SLOT_W-1:0] tx_free;
  logic [NUM_PORTS-1:0] rx_valid;
  logic [NUM_PORTS-1:0] rx_early;
  msg_t [NUM_PORTS-1:0] rx_msg;
  logic [NUM_PORTS-1:0] rx_pop;
  logic [NUM_PORTS-1:0] rx_commit;
  logic [NUM_PORTS-1:0][DATA_W-1:0] rx_operand;
  logic [NUM_CHILDREN-1:0] child_tx_valid;
  msg_t [NUM_CHILDREN-1:0] child_tx_msg;

  // NULL hold
  logic engine_parent_hold;
  logic [NUM_CHILDREN-1:0] engine_child_hold;
  logic fold_parent_hold;
  logic [NUM_CHILDREN-1:0] fold_child_hold;
  logic fanout_parent_hold;
  logic [NUM_CHILDREN-1:0] fanout_child_hold;
  logic parent_hold;
  logic [NUM_CHILDREN-1:0] child_hold;

  ddb_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  ddb_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_awvalid_i   (cfg_awvalid_i),
      .cfg_awready_o   (cfg_awready_o),
      .cfg_awaddr_i    (cfg_awaddr_i),
      .cfg_wvalid_i    (cfg_wvalid_i),
      .cfg_wready_o    (cfg_wready_o),
      .cfg_wdata_i     (cfg_wdata_i),
      .cfg_wstrb_i     (cfg_wstrb_i),
      .cfg_bvalid_o    (cfg_bvalid_o),
      .cfg_bready_i    (cfg_bready_i),
      .cfg_bresp_o     (cfg_bresp_o),
      .cfg_arvalid_i   (cfg_arvalid_i),
      .cfg_arready_o   (cfg_arready_o),
      .cfg_araddr_i    (cfg_araddr_i),
      .cfg_rvalid_o    (cfg_rvalid_o),
      .cfg_rready_i    (cfg_rready_i),
      .cfg_rdata_o     (cfg_rdata_o),
      .cfg_rresp_o     (cfg_rresp_o),
      .irq_o           (irq_o),
      .cmd_valid_o     (csr_cmd_valid),
      .cmd_event_o     (csr_cmd_ev),
      .cmd_pop_i       (csr_cmd_pop),
      .cmd_resp_valid_i(csr_resp_valid),
      .cmd_resp_i      (csr_resp),
      .link_cfg_o      (csr_link_cfg),
      .link_timing_o   (link_timing),
      .link_retrain_o  (link_retrain),
      .link_status_i   (link_status),
      .link_down_i     (link_down),
      .route_write_o   (route_write),
      .route_value_o   (route_value),
      .route_i         (route),
      .failover_i      (failover),
      .route_lost_i    (route_lost),
      .prescale_o      (prescale),
      .timeout_o       (timeout),
      .stale_i         (stale),
      .proto_err_i     (proto_err),
      .timeout_abort_i (timeout_abort),
      .init_done_i     (init_done),
      .sweep_busy_i    (sweep_busy),
      .drain_busy_i    (drain_busy),
      .quiesce_full_i  (quiesce_full)
  );

  ddb_arrival_port u_arrival (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awuser_i (s_axi_awuser_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_aruser_i (s_axi_aruser_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .wake_o         (wake_o),
      .ev_valid_o     (arr_ev_valid),
      .ev_o           (arr_ev),
      .ev_pop_i       (arr_ev_pop),
      .dec_valid_i    (arr_dec_valid),
      .dec_i          (arr_dec),
      .mark_valid_i   (mark_valid),
      .mark_group_i   (mark_group),
      .rel_valid_i    (rel_valid),
      .rel_ready_o    (rel_ready),
      .rel_members_o  (rel_members),
      .rel_i          (rel),
      .res_rd_valid_o (res_rd_valid),
      .res_rd_ready_i (res_rd_ready),
      .res_rd_row_o   (res_rd_row),
      .table_rd_data_i(table_rd_data),
      .res_wr_valid_o (res_wr_valid),
      .res_wr_ready_i (res_wr_ready),
      .res_wr_row_o   (res_wr_row)
  );

  ddb_result_table u_result_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .fold_rd_valid_i (fold_rd_valid),
      .fold_rd_ready_o (fold_rd_ready),
      .fold_rd_member_i(fold_rd_member),
      .fold_wr_valid_i (fold_wr_valid),
      .fold_wr_ready_o (fold_wr_ready),
      .fold_wr_member_i(fold_wr_member),
      .fold_wr_data_i  (fold_wr_data),
      .res_rd_valid_i  (res_rd_valid),
      .res_rd_ready_o  (res_rd_ready),
      .res_rd_row_i    (res_rd_row),
      .res_wr_valid_i  (res_wr_valid),
      .res_wr_ready_o  (res_wr_ready),
      .res_wr_row_i    (res_wr_row),
      .res_wr_data_i   (rel.result),
      .rd_data_o       (table_rd_data)
  );

  ddb_timeout u_timeout (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .prescale_i   (prescale),
      .tick_o       (tick),
      .check_valid_o(check_valid),
      .check_group_o(check_group),
      .check_pop_i  (check_pop),
      .link_down_i  (link_down),
      .sweep_valid_o(sweep_valid),
      .sweep_group_o(sweep_group),
      .sweep_pop_i  (sweep_pop),
      .port_fault_o (port_fault),
      .sweep_busy_o (sweep_busy)
  );

  // parent route
  if (BACKUP_EN) begin : g_failover
    ddb_failover u_failover (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .route_write_i(route_write),
        .route_value_i(route_value),
        .link_down_i  (link_down),
        .link_active_i(link_active),
        .port_fault_i (port_fault),
        .route_o      (route),
        .failover_o   (failover),
        .route_lost_o (route_lost)
    );
  end else begin : g_fixed_route
    // this build has no backup port, so route writes are dropped
    logic unused_route_write;
    assign unused_route_write = ^{route_write, route_value};
    assign route = 1'b0;
    assign failover = 1'b0;
    assign route_lost = 1'b0;
  end

  logic                   ev_valid;
  event_t                 ev;
  logic                   ev_up;
  logic                   ev_dj;
  logic                   retire_up;
  logic                   retire_dj;
  logic   [  GROUP_W-1:0] report_group;
  logic   [MISSING_W-1:0] report_missing;
  logic   [MISSING_W-1:0] read_missing;
  logic                   ev_open;

  ddb_event_sched u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .init_done_i        (init_done),
      .arr_valid_i        (arr_ev_valid),
      .arr_event_i        (arr_ev),
      .arr_pop_o          (arr_ev_pop),
      .rx_valid_i         (rx_valid),
      .rx_early_i         (rx_early),
      .rx_msg_i           (rx_msg),
      .rx_pop_o           (rx_pop),
      .check_valid_i      (check_valid),
      .check_group_i      (check_group),
      .check_pop_o        (check_pop),
      .sweep_valid_i      (sweep_valid),
      .sweep_group_i      (sweep_group),
      .sweep_pop_o        (sweep_pop),
      .cmd_valid_i        (cmd_valid),
      .cmd_event_i        (cmd_ev),
      .cmd_pop_o          (cmd_pop),
      .cmd_resp_valid_i   (cmd_resp_valid),
      .cmd_resp_i         (cmd_resp),
      .up_free_i          (up_free),
      .dj_free_i          (dj_free),
      .route_i            (route),
      .link_active_i      (link_active),
      .retire_up_i        (retire_up),
      .retire_dj_i        (retire_dj),
      .fold_item_free_i   (fold_item_free),
      .fold_done_free_i   (fold_done_free),
      .fold_done_busy_i   (fold_done_busy),
      .fold_done_group_i  (fold_done_group),
      .fold_job_valid_i   (fold_job_valid),
      .fold_job_complete_i(fold_job.complete),
      .fold_job_group_i   (fold_job.group),
      .fold_retire_up_i   (fold_retire_up),
      .fold_retire_dj_i   (fold_retire_dj),
      .report_group_i     (report_group),
      .report_missing_i   (report_missing),
      .read_missing_i     (read_missing),
      .ev_valid_o         (ev_valid),
      .ev_o               (ev),
      .ev_up_o            (ev_up),
      .ev_dj_o            (ev_dj),
      .ev_open_o          (ev_open)
  );

  ddb_group_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .ev_valid_i      (ev_valid),
      .ev_i            (ev),
      .ev_up_i         (ev_up),
      .ev_dj_i         (ev_dj),
      .ev_open_i       (ev_open),
      .retire_up_o     (retire_up),
      .retire_dj_o     (retire_dj),
      .report_group_o  (report_group),
      .report_missing_o(report_missing),
      .read_missing_o  (read_missing),
      .rx_operand_i    (rx_operand),
      .rx_commit_i     (rx_commit),
      .tick_i          (tick),
      .timeout_i       (timeout),
      .route_i         (route),
      .link_active_i   (link_active),
      .port_fault_i    (port_fault),
      .init_done_o     (init_done),
      .arr_dec_valid_o (arr_dec_valid),
      .arr_dec_o       (arr_dec),
      .mark_valid_o    (mark_valid),
      .mark_group_o    (mark_group),
      .up_valid_o      (engine_up_valid),
      .up_msg_o        (engine_up_msg),
      .dj_valid_o      (engine_dj_valid),
      .dj_o            (engine_dj),
      .fold_valid_o    (fold_job_valid),
      .fold_o          (fold_job),
      .cmd_resp_valid_o(cmd_resp_valid),
      .cmd_resp_o      (cmd_resp),
      .stale_o         (stale),
      .proto_err_o     (proto_err),
      .timeout_abort_o (timeout_abort),
      .parent_hold_o   (engine_parent_hold),
      .child_hold_o    (engine_child_hold)
  );

  // fold sums, which leave only in cycles the engine leaves free
  assign fold_out_ready = !engine_up_valid && !engine_dj_valid;

  if (FP32_EN) begin : g_fold
    fold_tag_t fold_out_tag;
    logic [NUM_CHILDREN-1:0] fold_out_children;
    logic [FP_W-1:0] fold_out_result;
    fold_fmt_e fold_out_fmt;

    ddb_fold_seq u_fold (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .job_valid_i     (fold_job_valid),
        .job_i           (fold_job),
        .cancel_valid_i  (mark_valid),
        .cancel_group_i  (mark_group),
        .clear_valid_i   (rel_members != '0),
        .clear_members_i (rel_members),
        .fold_rd_valid_o (fold_rd_valid),
        .fold_rd_ready_i (fold_rd_ready),
        .fold_rd_member_o(fold_rd_member),
        .fold_wr_valid_o (fold_wr_valid),
        .fold_wr_ready_i (fold_wr_ready),
        .fold_wr_member_o(fold_wr_member),
        .fold_wr_data_o  (fold_wr_data),
        .rd_data_i       (table_rd_data),
        .item_free_o     (fold_item_free),
        .done_free_o     (fold_done_free),
        .done_busy_o     (fold_done_busy),
        .done_group_o    (fold_done_group),
        .abort_group_i   (fanout_fold_group),
        .abort_busy_o    (fanout_fold_busy),
        .drain_group_i   (drain_fold_group),
        .drain_busy_o    (drain_fold_busy),
        .out_ready_i     (fold_out_ready),
        .up_valid_o      (fold_up_valid),
        .dj_valid_o      (fold_dj_valid),
        .out_tag_o       (fold_out_tag),
        .out_children_o  (fold_out_children),
        .out_result_o    (fold_out_result),
        .out_fmt_o       (fold_out_fmt),
        .retire_up_o     (fold_retire_up),
        .retire_dj_o     (fold_retire_dj),
        .parent_hold_o   (fold_parent_hold),
        .child_hold_o    (fold_child_hold)
    );

    always_comb begin
      fold_up_msg = '0;
      fold_up_msg.ftype = FLIT_ARRIVE;
      fold_up_msg.group = FLIT_GROUP_W'(fold_out_tag.group);
      fold_up_msg.sense = fold_out_tag.sense;
      fold_up_msg.epoch = fold_out_tag.epoch;
      fold_up_msg.op = fold_op(fold_out_fmt);
      fold_up_msg.operand = {{(DATA_W - FP_W) {1'b0}}, fold_out_result};

      fold_dj = '0;
      fold_dj.kind = DJ_RELEASE;
      fold_dj.group = fold_out_tag.group;
      fold_dj.epoch = fold_out_tag.epoch;
      fold_dj.sense = fold_out_tag.sense;
      fold_dj.outcome = OUT_RELEASED;
      fold_dj.local_members = 1'b1;
      fold_dj.child_ports = fold_out_children;
      fold_dj.op = fold_op(fold_out_fmt);
      fold_dj.result = {{(DATA_W - FP_W) {1'b0}}, fold_out_result};
    end
  end else begin : g_no_fold
    logic unused_fold;
    assign unused_fold = ^{fold_job_valid, fold_job, fold_out_ready, fold_rd_ready, fold_wr_ready, rel_members,
                           table_rd_data, fanout_fold_group, drain_fold_group};
    assign fold_item_free = FOLD_ITEM_FREE_W'(FOLD_ITEMS);
    assign fold_done_free = FOLD_DONE_FREE_W'(FOLD_DONE);
    assign fold_done_busy = '0;
    assign fold_done_group = '0;
    assign fanout_fold_busy = 1'b0;
    assign drain_fold_busy = 1'b0;
    assign fold_rd_valid = 1'b0;
    assign fold_rd_member = '0;
    assign fold_wr_valid = 1'b0;
    assign fold_wr_member = '0;
    assign fold_wr_data = '0;
    assign fold_up_valid = 1'b0;
    assign fold_up_msg = '0;
    assign fold_dj_valid = 1'b0;
    assign fold_dj = '0;
    assign fold_retire_up = 1'b0;
    assign fold_retire_dj = 1'b0;
    assign fold_parent_hold = 1'b0;
    assign fold_child_hold = '0;
  end


  // a fold output that meets an engine output waits in the fold for the next free cycle
  assign up_valid = engine_up_valid || (fold_up_valid && fold_out_ready);
  assign up_msg = engine_up_valid ? engine_up_msg : fold_up_msg;
  assign dj_valid = engine_dj_valid || (fold_dj_valid && fold_out_ready);
  assign dj = engine_dj_valid ? engine_dj : fold_dj;

  ddb_release_fanout u_fanout (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .dj_valid_i      (dj_valid),
      .dj_i            (dj),
      .dj_free_o       (dj_free),
      .rel_valid_o     (rel_valid),
      .rel_o           (rel),
      .rel_ready_i     (rel_ready),
      .fold_group_o    (fanout_fold_group),
      .fold_busy_i     (fanout_fold_busy),
      .child_tx_valid_o(child_tx_valid),
      .child_tx_msg_o  (child_tx_msg),
      .child_tx_ready_i(tx_ready[NUM_CHILDREN-1:0]),
      .parent_hold_o   (fanout_parent_hold),
      .child_hold_o    (fanout_child_hold)
  );

  // a message on its way holds back NULL flits on its port, and parent_hold follows the route
  assign parent_hold = engine_parent_hold || fold_parent_hold || fanout_parent_hold;
  assign child_hold  = engine_child_hold | fold_child_hold | fanout_child_hold;

  // quiesce drain, which shares the command source with the registers
  ddb_reconfig u_reconfig (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .csr_cmd_valid_i (csr_cmd_valid),
      .csr_cmd_event_i (csr_cmd_ev),
      .csr_cmd_pop_o   (csr_cmd_pop),
      .csr_resp_valid_o(csr_resp_valid),
      .csr_resp_o      (csr_resp),
      .cmd_valid_o     (cmd_valid),
      .cmd_event_o     (cmd_ev),
      .cmd_pop_i       (cmd_pop),
      .cmd_resp_valid_i(cmd_resp_valid),
      .cmd_resp_i      (cmd_resp),
      .route_i         (route),
      .dj_valid_i      (dj_valid),
      .dj_free_i       (dj_free),
      .fold_group_o    (drain_fold_group),
      .fold_busy_i     (drain_fold_busy),
      .tx_valid_i      (tx_valid),
      .tx_ready_i      (tx_ready),
      .tx_free_i       (tx_free),
      .link_active_i   (link_active),
      .link_down_i     (link_down),
      .busy_o          (drain_busy),
      .slots_full_o    (quiesce_full)
  );

  // transmit sources: children take down messages, the parent route takes up messages
  always_comb begin
    tx_valid = '0;
    tx_msg = '0;
    tx_valid[NUM_CHILDREN-1:0] = child_tx_valid;
    tx_msg[NUM_CHILDREN-1:0] = child_tx_msg;
    tx_valid[PORT_PARENT] = up_valid && !route;
    tx_msg[PORT_PARENT] = up_msg;
    tx_valid[PORT_BACKUP] = up_valid && route;
    tx_msg[PORT_BACKUP] = up_msg;
  end

  assign up_free = route ? tx_free[PORT_BACKUP] : tx_free[PORT_PARENT];

  // a port stays down until its own fault sweep is over
  always_comb begin
    link_cfg = csr_link_cfg;
    for (int port = 0; port < NUM_PORTS; port++) begin
      link_cfg[port].hold_down = port_fault[port];
    end
  end

  for (genvar port = 0; port < NUM_CHILDREN; port++) begin : g_child_link
    ddb_link u_link (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .cfg_i         (link_cfg[port]),
        .timing_i      (link_timing),
        .retrain_i     (link_retrain[port]),
        .tx_valid_i    (tx_valid[port]),
        .tx_msg_i      (tx_msg[port]),
        .tx_ready_o    (tx_ready[port]),
        .tx_free_o     (tx_free[port]),
        .null_hold_i   (child_hold[port]),
        .rx_valid_o    (rx_valid[port]),
        .rx_early_o    (rx_early[port]),
        .rx_msg_o      (rx_msg[port]),
        .rx_pop_i      (rx_pop[port]),
        .rx_commit_o   (rx_commit[port]),
        .status_o      (link_status[port]),
        .down_o        (link_down[port]),
        .phy_tx_data_o (phy_tx_data_o[port]),
        .phy_tx_valid_o(phy_tx_valid_o[port]),
        .phy_tx_ready_i(phy_tx_ready_i[port]),
        .phy_rx_data_i (phy_rx_data_i[port]),
        .phy_rx_valid_i(phy_rx_valid_i[port]),
        .phy_link_up_i (phy_link_up_i[port])
    );
  end

  // the parent and backup ports share one replay store and one receive store
  if (BACKUP_EN) begin : g_parent_pair
    msg_t pair_rx_msg;
    // both ports carry the up message
    logic unused_backup_msg;

    assign rx_msg[PORT_PARENT] = pair_rx_msg;
    assign rx_msg[PORT_BACKUP] = pair_rx_msg;
    assign unused_backup_msg   = ^tx_msg[PORT_BACKUP];

    ddb_link_pair u_links (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .route_i       (route),
        .cfg_i         (link_cfg[PORT_BACKUP:PORT_PARENT]),
        .timing_i      (link_timing),
        .retrain_i     (link_retrain[PORT_BACKUP:PORT_PARENT]),
        .tx_valid_i    (tx_valid[PORT_BACKUP:PORT_PARENT]),
        .tx_msg_i      (tx_msg[PORT_PARENT]),
        .tx_ready_o    (tx_ready[PORT_BACKUP:PORT_PARENT]),
        .tx_free_o     (tx_free[PORT_BACKUP:PORT_PARENT]),
        .null_hold_i   (parent_hold),
        .rx_valid_o    (rx_valid[PORT_BACKUP:PORT_PARENT]),
        .rx_early_o    (rx_early[PORT_BACKUP:PORT_PARENT]),
        .rx_msg_o      (pair_rx_msg),
        .rx_pop_i      (rx_pop[PORT_BACKUP:PORT_PARENT]),
        .rx_commit_o   (rx_commit[PORT_BACKUP:PORT_PARENT]),
        .status_o      (link_status[PORT_BACKUP:PORT_PARENT]),
        .down_o        (link_down[PORT_BACKUP:PORT_PARENT]),
        .phy_tx_data_o (phy_tx_data_o[PORT_BACKUP:PORT_PARENT]),
        .phy_tx_valid_o(phy_tx_valid_o[PORT_BACKUP:PORT_PARENT]),
        .phy_tx_ready_i(phy_tx_ready_i[PORT_BACKUP:PORT_PARENT]),
        .phy_rx_data_i (phy_rx_data_i[PORT_BACKUP:PORT_PARENT]),
        .phy_rx_valid_i(phy_rx_valid_i[PORT_BACKUP:PORT_PARENT]),
        .phy_link_up_i (phy_link_up_i[PORT_BACKUP:PORT_PARENT])
    );
  end else begin : g_parent_link
    ddb_link u_link (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .cfg_i         (link_cfg[PORT_PARENT]),
        .timing_i      (link_timing),
        .retrain_i     (link_retrain[PORT_PARENT]),
        .tx_valid_i    (tx_valid[PORT_PARENT]),
        .tx_msg_i      (tx_msg[PORT_PARENT]),
        .tx_ready_o    (tx_ready[PORT_PARENT]),
        .tx_free_o     (tx_free[PORT_PARENT]),
        .null_hold_i   (parent_hold),
        .rx_valid_o    (rx_valid[PORT_PARENT]),
        .rx_early_o    (rx_early[PORT_PARENT]),
        .rx_msg_o      (rx_msg[PORT_PARENT]),
        .rx_pop_i      (rx_pop[PORT_PARENT]),
        .rx_commit_o   (rx_commit[PORT_PARENT]),
        .status_o      (link_status[PORT_PARENT]),
        .down_o        (link_down[PORT_PARENT]),
        .phy_tx_data_o (phy_tx_data_o[PORT_PARENT]),
        .phy_tx_valid_o(phy_tx_valid_o[PORT_PARENT]),
        .phy_tx_ready_i(phy_tx_ready_i[PORT_PARENT]),
        .phy_rx_data_i (phy_rx_data_i[PORT_PARENT]),
        .phy_rx_valid_i(phy_rx_valid_i[PORT_PARENT]),
        .phy_link_up_i (phy_link_up_i[PORT_PARENT])
    );

    // the backup port is left out of this build
    logic unused_backup;
    assign unused_backup = ^{phy_tx_ready_i[PORT_BACKUP], phy_rx_data_i[PORT_BACKUP],
                             phy_rx_valid_i[PORT_BACKUP], phy_link_up_i[PORT_BACKUP],
                             link_cfg[PORT_BACKUP], link_retrain[PORT_BACKUP],
                             tx_valid[PORT_BACKUP], tx_msg[PORT_BACKUP], rx_pop[PORT_BACKUP]};
    assign tx_ready[PORT_BACKUP] = 1'b1;
    assign tx_free[PORT_BACKUP] = '0;
    assign rx_valid[PORT_BACKUP] = 1'b0;
    assign rx_early[PORT_BACKUP] = 1'b0;
    assign rx_msg[PORT_BACKUP] = '0;
    assign rx_commit[PORT_BACKUP] = 1'b0;
    assign link_status[PORT_BACKUP] = '0;
    assign link_down[PORT_BACKUP] = 1'b0;
    assign phy_tx_data_o[PORT_BACKUP] = '0;
    assign phy_tx_valid_o[PORT_BACKUP] = 1'b0;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_active
    assign link_active[port] = link_status[port].state == LINK_ACTIVE;
  end

  // early messages: operands of the link heads for the engine
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rx_operand
    assign rx_operand[port] = rx_msg[port].operand;
  end

  `DDB_ASSERT(a_up_has_room, up_valid |-> (route ? tx_ready[PORT_BACKUP] : tx_ready[PORT_PARENT]))
  // NULL hold lead. The link registers its hold, so a NULL can still start in the first cycle of
  // a hold and keeps the wire for four beats. An ARRIVE or RELEASE handed to a link must have
  // found its port held in each of the NULL_HOLD_LEAD cycles before, so that such a NULL ends
  // before the message could start. An ABORT is decided only in the cycle before it is handed
  // on, so it is checked for that cycle alone and can meet a NULL.
  localparam int unsigned NULL_HOLD_LEAD = 3;

`ifndef SYNTHESIS
  logic [NULL_HOLD_LEAD-1:0] parent_held_q;
  logic [NULL_HOLD_LEAD-1:0][NUM_CHILDREN-1:0] child_held_q;
  logic parent_lead;
  logic [NUM_CHILDREN-1:0] child_lead;
  logic [NUM_CHILDREN-1:0] child_tx_abort;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      parent_held_q <= '0;
      child_held_q  <= '0;
    end else begin
      parent_held_q <= {parent_held_q[NULL_HOLD_LEAD-2:0], parent_hold};
      child_held_q  <= {child_held_q[NULL_HOLD_LEAD-2:0], child_hold};
    end
  end

  always_comb begin
    parent_lead = &parent_held_q;
    child_lead  = '1;
    for (int k = 0; k < NULL_HOLD_LEAD; k++) begin
      child_lead = child_lead & child_held_q[k];
    end
    for (int p = 0; p < NUM_CHILDREN; p++) begin
      child_tx_abort[p] = child_tx_msg[p].ftype == FLIT_ABORT;
    end
  end

  // lead per source, where each hands its message on
  `DDB_ASSERT(a_engine_up_lead,
              engine_up_valid && (engine_up_msg.ftype != FLIT_ABORT) |-> parent_lead)
  `DDB_ASSERT(a_fold_up_lead, fold_up_valid && fold_out_ready |-> parent_lead)
  `DDB_ASSERT(
      a_engine_dj_lead,
      engine_dj_valid && (engine_dj.kind == DJ_RELEASE) |-> (engine_dj.child_ports & ~child_lead) == '0)
  `DDB_ASSERT(a_fold_dj_lead,
              fold_dj_valid && fold_out_ready |-> (fold_dj.child_ports & ~child_lead) == '0)
  `DDB_ASSERT(a_fanout_lead, (child_tx_valid & ~child_tx_abort & ~child_lead) == '0)
`endif

  // every message, an ABORT included, reaches its link under a hold set in the cycle before
  `DDB_ASSERT(a_up_held, up_valid |-> $past(parent_hold))
  `DDB_ASSERT(a_child_held, (child_tx_valid & ~$past(child_hold)) == '0)
  `DDB_ASSERT(a_known_wake, !$isunknown(wake_o))

endmodule
