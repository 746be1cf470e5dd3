`include "ddb_assert.svh"

module ddb_csr
  import ddb_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample the reset synchronously in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // configuration slave
    input  logic                          cfg_awvalid_i,
    output logic                          cfg_awready_o,
    input  logic      [  LITE_ADDR_W-1:0] cfg_awaddr_i,
    input  logic                          cfg_wvalid_i,
    output logic                          cfg_wready_o,
    input  logic      [  LITE_DATA_W-1:0] cfg_wdata_i,
    input  logic      [LITE_DATA_W/8-1:0] cfg_wstrb_i,
    output logic                          cfg_bvalid_o,
    input  logic                          cfg_bready_i,
    output axi_resp_e                     cfg_bresp_o,
    input  logic                          cfg_arvalid_i,
    output logic                          cfg_arready_o,
    input  logic      [  LITE_ADDR_W-1:0] cfg_araddr_i,
    output logic                          cfg_rvalid_o,
    input  logic                          cfg_rready_i,
    output logic      [  LITE_DATA_W-1:0] cfg_rdata_o,
    output axi_resp_e                     cfg_rresp_o,

    output logic irq_o,

    // group commands
    output logic      cmd_valid_o,
    output event_t    cmd_event_o,
    input  logic      cmd_pop_i,
    input  logic      cmd_resp_valid_i,
    input  cmd_resp_t cmd_resp_i,

    // links and route
    output link_cfg_t    [NUM_PORTS-1:0] link_cfg_o,
    output link_timing_t                 link_timing_o,
    output logic         [NUM_PORTS-1:0] link_retrain_o,
    input  link_status_t [NUM_PORTS-1:0] link_status_i,
    input  logic         [NUM_PORTS-1:0] link_down_i,
    output logic                         route_write_o,
    output logic                         route_value_o,
    input  logic                         route_i,
    input  logic                         failover_i,
    input  logic                         route_lost_i,

    // timeout
    output logic [  PRESCALE_W-1:0]             prescale_o,
    output logic [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout_o,

    // engine reports
    input logic stale_i,
    input logic proto_err_i,
    input logic timeout_abort_i,
    input logic init_done_i,
    input logic sweep_busy_i,
    input logic drain_busy_i,
    input logic quiesce_full_i
);

  localparam int unsigned STRB_W = LITE_DATA_W / 8;
  localparam int unsigned COUNTER_W = 16;
  localparam int unsigned MASK_VIEW_W = 2 * LITE_DATA_W;
  localparam int unsigned LINK_STRIDE_SHIFT = $clog2(REG_LINK_STRIDE);
  localparam logic [LITE_ADDR_W-1:0] LINK_END = REG_LINK_BASE + LITE_ADDR_W'(NUM_PORTS) * REG_LINK_STRIDE;

  // field positions
  localparam int unsigned BUILD_GROUPS_LSB = 0;
  localparam int unsigned BUILD_GROUPS_W = 16;
  localparam int unsigned BUILD_MEMBERS_LSB = 16;
  localparam int unsigned BUILD_MEMBERS_W = 8;
  localparam int unsigned BUILD_FP32_BIT = 24;
  localparam int unsigned BUILD_BACKUP_BIT = 25;
  localparam int unsigned STATUS_INIT_BIT = 0;
  localparam int unsigned STATUS_ROUTE_BIT = 1;
  localparam int unsigned STATUS_SWEEP_BIT = 2;
  localparam int unsigned STATUS_DRAIN_BIT = 3;
  localparam int unsigned STATUS_QUIESCE_FULL_BIT = 4;
  localparam int unsigned ROUTE_BIT = 0;
  localparam int unsigned LINK_ENABLE_BIT = 0;
  localparam int unsigned LINK_RETRAIN_BIT = 1;
  localparam int unsigned LINK_STATE_LSB = 0;
  localparam int unsigned LINK_ALIGNED_BIT = 2;
  localparam int unsigned LINK_UP_BIT = 3;
  localparam int unsigned LINK_HELD_BIT = 4;
  localparam int unsigned GCMD_GROUP_LSB = 0;
  localparam int unsigned GCMD_CMD_LSB = 8;
  localparam int unsigned GCFG_CHILD_LSB = 0;
  localparam int unsigned GCFG_ROOT_BIT = 4;
  localparam int unsigned GCFG_OP_LSB = 8;
  localparam int unsigned GCFG_TENANT_LSB = 12;
  localparam int unsigned GCFG_TIMEOUT_SEL_LSB = 16;
  localparam int unsigned GCFG_EPOCH_LSB = 20;
  localparam int unsigned GCFG_SENSE_BIT = 23;
  localparam int unsigned GRD_STATE_LSB = 0;
  localparam int unsigned GRD_CAUSE_LSB = 4;
  localparam int unsigned GRD_COUNTER_LSB = 6;
  localparam int unsigned GRD_CHILD_LSB = 13;
  localparam int unsigned GRD_ARMED_BIT = 17;
  localparam int unsigned GRD_DEADLINE_LSB = 18;

  // fault status bits
  localparam logic [FAULT_W-1:0] FAULT_DEFINED =
      FAULT_W'((1 << NUM_PORTS) - 1) << FAULT_LINK_LSB
      | FAULT_W'(1) << FAULT_TIMEOUT
      | FAULT_W'(1) << FAULT_PROTOCOL
      | FAULT_W'(1) << FAULT_FAILOVER
      | FAULT_W'(1) << FAULT_ROUTE_LOST;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_BUILD,
    SEL_STATUS,
    SEL_ROUTE,
    SEL_FAULT,
    SEL_IRQ_EN,
    SEL_PRESCALE,
    SEL_TIMEOUT,
    SEL_REPLAY_TIMER,
    SEL_RETRY_LIMIT,
    SEL_KEEPALIVE,
    SEL_IDLE_DOWN,
    SEL_STALE_COUNT,
    SEL_PROTO_COUNT,
    SEL_TIMEOUT_COUNT,
    SEL_LINK_CTRL,
    SEL_LINK_STATUS,
    SEL_LINK_CRC_ERR,
    SEL_LINK_REPLAYS,
    SEL_GCMD,
    SEL_GCFG_MASK_LO,
    SEL_GCFG_MASK_HI,
    SEL_GCFG,
    SEL_GRD_MASK_LO,
    SEL_GRD_MASK_HI,
    SEL_GRD_CFG,
    SEL_GRD_STATE,
    SEL_GRD_ACC_LO,
    SEL_GRD_ACC_HI
  } reg_sel_e;

  typedef struct packed {
    reg_sel_e          sel;
    logic [PORT_W-1:0] index;
  } reg_decode_t;

  typedef struct packed {
    cmd_e                    cmd;
    logic [FLIT_GROUP_W-1:0] group;
  } gcmd_t;

  typedef struct packed {
    logic [TICK_W-1:0]       deadline;
    logic                    armed;
    logic [NUM_CHILDREN-1:0] child_arrived;
    logic [COUNT_W-1:0]      counter;
    cause_e                  cause;
    gstate_e                 state;
  } grd_state_t;

  typedef enum logic [1:0] {
    GCMD_IDLE,
    GCMD_ISSUE,
    GCMD_WAIT
  } gcmd_state_e;

  function automatic reg_decode_t decode(logic [LITE_ADDR_W-1:0] addr);
    logic [LITE_ADDR_W-1:0] link_offset;
    logic [LITE_ADDR_W-1:0] link_reg;
    decode = '{sel: SEL_NONE, index: '0};
    link_offset = addr - REG_LINK_BASE;
    link_reg = link_offset & (REG_LINK_STRIDE - 1'b1);
    case (addr)
      REG_ID: decode.sel = SEL_ID;
      REG_BUILD: decode.sel = SEL_BUILD;
      REG_STATUS: decode.sel = SEL_STATUS;
      REG_ROUTE: decode.sel = SEL_ROUTE;
      REG_FAULT: decode.sel = SEL_FAULT;
      REG_IRQ_EN: decode.sel = SEL_IRQ_EN;
      REG_PRESCALE: decode.sel = SEL_PRESCALE;
      REG_TIMEOUT0: decode.sel = SEL_TIMEOUT;
      REG_TIMEOUT1: begin
        decode.sel   = SEL_TIMEOUT;
        decode.index = PORT_W'(1);
      end
      REG_TIMEOUT2: begin
        decode.sel   = SEL_TIMEOUT;
        decode.index = PORT_W'(2);
      end
      REG_REPLAY_TIMER: decode.sel = SEL_REPLAY_TIMER;
      REG_RETRY_LIMIT: decode.sel = SEL_RETRY_LIMIT;
      REG_KEEPALIVE: decode.sel = SEL_KEEPALIVE;
      REG_IDLE_DOWN: decode.sel = SEL_IDLE_DOWN;
      REG_STALE_COUNT: decode.sel = SEL_STALE_COUNT;
      REG_PROTO_COUNT: decode.sel = SEL_PROTO_COUNT;
      REG_TIMEOUT_COUNT: decode.sel = SEL_TIMEOUT_COUNT;
      REG_GCMD: decode.sel = SEL_GCMD;
      REG_GCFG_MASK_LO: decode.sel = SEL_GCFG_MASK_LO;
      REG_GCFG_MASK_HI: decode.sel = SEL_GCFG_MASK_HI;
      REG_GCFG: decode.sel = SEL_GCFG;
      REG_GRD_MASK_LO: decode.sel = SEL_GRD_MASK_LO;
      REG_GRD_MASK_HI: decode.sel = SEL_GRD_MASK_HI;
      REG_GRD_CFG: decode.sel = SEL_GRD_CFG;
      REG_GRD_STATE: decode.sel = SEL_GRD_STATE;
      REG_GRD_ACC_LO: decode.sel = SEL_GRD_ACC_LO;
      REG_GRD_ACC_HI: decode.sel = SEL_GRD_ACC_HI;
      default: begin
        if (addr >= REG_LINK_BASE && addr < LINK_END) begin
          decode.index = PORT_W'(link_offset >> LINK_STRIDE_SHIFT);
          case (link_reg)
            REG_LINK_CTRL: decode.sel = SEL_LINK_CTRL;
            REG_LINK_STATUS: decode.sel = SEL_LINK_STATUS;
            REG_LINK_CRC_ERR: decode.sel = SEL_LINK_CRC_ERR;
            REG_LINK_REPLAYS: decode.sel = SEL_LINK_REPLAYS;
            default: decode.sel = SEL_NONE;
          endcase
        end
      end
    endcase
  endfunction

  // the member mask is read through its own pair of registers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LITE_DATA_W-1:0] gcfg_word(gcfg_t cfg);
    gcfg_word = '0;
    gcfg_word[GCFG_CHILD_LSB+:NUM_CHILDREN] = cfg.child_mask;
    gcfg_word[GCFG_ROOT_BIT] = cfg.root;
    gcfg_word[GCFG_OP_LSB+:OP_W] = cfg.op;
    gcfg_word[GCFG_TENANT_LSB+:TENANT_W] = cfg.tenant;
    gcfg_word[GCFG_TIMEOUT_SEL_LSB+:TIMEOUT_SEL_W] = cfg.timeout_sel;
    gcfg_word[GCFG_EPOCH_LSB+:EPOCH_W] = cfg.epoch;
    gcfg_word[GCFG_SENSE_BIT] = cfg.sense;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LITE_DATA_W-1:0] grd_state_word(grd_state_t state);
    grd_state_word = '0;
    grd_state_word[GRD_STATE_LSB+:$bits(gstate_e)] = state.state;
    grd_state_word[GRD_CAUSE_LSB+:$bits(cause_e)] = state.cause;
    grd_state_word[GRD_COUNTER_LSB+:COUNT_W] = state.counter;
    grd_state_word[GRD_CHILD_LSB+:NUM_CHILDREN] = state.child_arrived;
    grd_state_word[GRD_ARMED_BIT] = state.armed;
    grd_state_word[GRD_DEADLINE_LSB+:TICK_W] = state.deadline;
  endfunction

  function automatic logic [LITE_DATA_W-1:0] mask_half(logic [NUM_MEMBERS-1:0] mask, logic high);
    logic [MASK_VIEW_W-1:0] view;
    view = MASK_VIEW_W'(mask);
    mask_half = high ? view[MASK_VIEW_W-1:LITE_DATA_W] : view[LITE_DATA_W-1:0];
  endfunction

  function automatic logic [COUNTER_W-1:0] count_next(logic [COUNTER_W-1:0] count, logic clear,
                                                      logic event_seen);
    count_next = clear ? '0 : count;
    if (event_seen && count_next != '1) count_next = count_next + 1'b1;
  endfunction

  // write channel holding registers
  logic                                        aw_full_q;
  logic                                        aw_full_d;
  logic         [ LITE_ADDR_W-1:0]             aw_addr_q;
  logic                                        w_full_q;
  logic                                        w_full_d;
  logic         [ LITE_DATA_W-1:0]             w_data_q;
  logic         [      STRB_W-1:0]             w_strb_q;
  logic                                        bvalid_q;
  logic                                        bvalid_d;
  axi_resp_e                                   bresp_q;
  axi_resp_e                                   bresp_d;

  // read channel registers
  logic                                        ar_full_q;
  logic                                        ar_full_d;
  logic         [ LITE_ADDR_W-1:0]             ar_addr_q;
  logic                                        rvalid_q;
  logic                                        rvalid_d;
  logic         [ LITE_DATA_W-1:0]             rdata_q;
  axi_resp_e                                   rresp_q;

  // group command
  gcmd_state_e                                 gcmd_state_q;
  gcmd_state_e                                 gcmd_state_d;
  gcmd_t                                       gcmd_q;
  gcfg_t                                       gcfg_q;
  gcfg_t                                       gcfg_d;
  gcfg_t                                       grd_cfg_q;
  grd_state_t                                  grd_state_q;
  logic         [      DATA_W-1:0]             grd_acc_q;

  // configuration and status
  logic         [     FAULT_W-1:0]             fault_q;
  logic         [     FAULT_W-1:0]             fault_d;
  logic         [     FAULT_W-1:0]             fault_set;
  logic         [     FAULT_W-1:0]             fault_clear;
  logic         [     FAULT_W-1:0]             irq_en_q;
  logic         [  PRESCALE_W-1:0]             prescale_q;
  logic         [NUM_TIMEOUTS-1:0][TICK_W-1:0] timeout_q;
  link_timing_t                                link_timing_q;
  logic         [   COUNTER_W-1:0]             stale_count_q;
  logic         [   COUNTER_W-1:0]             proto_count_q;
  logic         [   COUNTER_W-1:0]             timeout_count_q;
  logic         [   NUM_PORTS-1:0]             link_enable_q;
  logic         [   NUM_PORTS-1:0]             link_retrain_q;
  logic         [   NUM_PORTS-1:0]             link_retrain_d;

  // write decode
  reg_decode_t                                 write_decode;
  logic                                        write_fire;
  logic                                        write_legal;
  logic                                        write_ok;
  logic         [  PRESCALE_W-1:0]             prescale_value;
  logic         [      TICK_W-1:0]             timeout_value;
  gcmd_t                                       gcmd_value;
  logic                                        gcmd_known;
  logic                                        gcmd_in_range;
  logic                                        gcmd_to_engine;

  // read decode
  reg_decode_t                                 read_decode;
  logic                                        read_move;
  logic         [ LITE_DATA_W-1:0]             read_data;
  logic                                        read_hit;

  // channel handshakes, none taken during reset
  assign cfg_awready_o = rst_ni && !aw_full_q;
  assign cfg_wready_o = rst_ni && !w_full_q;
  assign cfg_arready_o = rst_ni && !ar_full_q;
  assign cfg_bvalid_o = bvalid_q;
  assign cfg_bresp_o = bresp_q;
  assign cfg_rvalid_o = rvalid_q;
  assign cfg_rdata_o = rdata_q;
  assign cfg_rresp_o = rresp_q;

  // write execution
  assign write_fire = aw_full_q && w_full_q && !bvalid_q && gcmd_state_q == GCMD_IDLE;
  assign write_decode = decode(aw_addr_q);
  assign prescale_value = w_data_q[PRESCALE_W-1:0];
  assign timeout_value = w_data_q[TICK_W-1:0];
  assign gcmd_value = '{
          cmd: cmd_e'(w_data_q[GCMD_CMD_LSB+:$bits(cmd_e)]),
          group: w_data_q[GCMD_GROUP_LSB+:FLIT_GROUP_W]
      };
  assign gcmd_known = gcmd_value.cmd <= CMD_SET_EPOCH;
  assign gcmd_in_range = {1'b0, gcmd_value.group} < (FLIT_GROUP_W + 1)'(NUM_GROUPS);
  assign gcmd_to_engine = gcmd_value.cmd != CMD_NOP;

  always_comb begin
    unique case (write_decode.sel)
      SEL_ROUTE,
      SEL_FAULT,
      SEL_IRQ_EN,
      SEL_REPLAY_TIMER,
      SEL_RETRY_LIMIT,
      SEL_KEEPALIVE,
      SEL_IDLE_DOWN,
      SEL_STALE_COUNT,
      SEL_PROTO_COUNT,
      SEL_TIMEOUT_COUNT,
      SEL_LINK_CTRL,
      SEL_GCFG_MASK_LO,
      SEL_GCFG_MASK_HI,
      SEL_GCFG:
      write_legal = 1'b1;
      SEL_PRESCALE:
      write_legal = prescale_value == '0 || prescale_value >= PRESCALE_W'(PRESCALE_MIN);
      SEL_TIMEOUT:
      write_legal = timeout_value >= TICK_W'(TIMEOUT_MIN) && timeout_value <= TICK_W'(TIMEOUT_MAX);
      SEL_GCMD: write_legal = gcmd_known && gcmd_in_range;
      default: write_legal = 1'b0;
    endcase
  end

  assign write_ok = write_fire && (&w_strb_q) && write_legal;

  always_comb begin
    aw_full_d = aw_full_q;
    w_full_d = w_full_q;
    bvalid_d = bvalid_q;
    bresp_d = bresp_q;
    gcmd_state_d = gcmd_state_q;

    if (cfg_awvalid_i && cfg_awready_o) aw_full_d = 1'b1;
    if (cfg_wvalid_i && cfg_wready_o) w_full_d = 1'b1;
    if (bvalid_q && cfg_bready_i) bvalid_d = 1'b0;

    if (write_fire) begin
      aw_full_d = 1'b0;
      w_full_d  = 1'b0;
      if (write_ok && write_decode.sel == SEL_GCMD && gcmd_to_engine) begin
        gcmd_state_d = GCMD_ISSUE;
      end else begin
        bvalid_d = 1'b1;
        bresp_d  = write_ok ? AXI_OKAY : AXI_SLVERR;
      end
    end

    unique case (gcmd_state_q)
      GCMD_ISSUE: if (cmd_pop_i) gcmd_state_d = GCMD_WAIT;
      GCMD_WAIT: begin
        if (cmd_resp_valid_i) begin
          gcmd_state_d = GCMD_IDLE;
          bvalid_d = 1'b1;
          bresp_d = cmd_resp_i.ok ? AXI_OKAY : AXI_SLVERR;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= AXI_OKAY;
      gcmd_state_q <= GCMD_IDLE;
    end else begin
      aw_full_q <= aw_full_d;
      w_full_q <= w_full_d;
      bvalid_q <= bvalid_d;
      bresp_q <= bresp_d;
      gcmd_state_q <= gcmd_state_d;
    end
  end

  // held write beats need no reset
  always_ff @(posedge clk_i) begin
    if (cfg_awvalid_i && cfg_awready_o) aw_addr_q <= cfg_awaddr_i;
    if (cfg_wvalid_i && cfg_wready_o) begin
      w_data_q <= cfg_wdata_i;
      w_strb_q <= cfg_wstrb_i;
    end
  end

  // group command and read-back
  always_comb begin
    gcfg_d = gcfg_q;
    if (write_ok) begin
      unique case (write_decode.sel)
        SEL_GCFG_MASK_LO:
        gcfg_d.member_mask = NUM_MEMBERS'({mask_half(gcfg_q.member_mask, 1'b1), w_data_q});
        SEL_GCFG_MASK_HI:
        gcfg_d.member_mask = NUM_MEMBERS'({w_data_q, mask_half(gcfg_q.member_mask, 1'b0)});
        SEL_GCFG: begin
          gcfg_d.child_mask = w_data_q[GCFG_CHILD_LSB+:NUM_CHILDREN];
          gcfg_d.root = w_data_q[GCFG_ROOT_BIT];
          gcfg_d.op = op_e'(w_data_q[GCFG_OP_LSB+:OP_W]);
          gcfg_d.tenant = w_data_q[GCFG_TENANT_LSB+:TENANT_W];
          gcfg_d.timeout_sel = w_data_q[GCFG_TIMEOUT_SEL_LSB+:TIMEOUT_SEL_W];
          gcfg_d.epoch = w_data_q[GCFG_EPOCH_LSB+:EPOCH_W];
          gcfg_d.sense = w_data_q[GCFG_SENSE_BIT];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gcmd_q <= '{cmd: CMD_NOP, group: '0};
      gcfg_q <= '0;
      grd_cfg_q <= '0;
      grd_state_q <= '0;
      grd_acc_q <= '0;
    end else begin
      if (write_ok && write_decode.sel == SEL_GCMD) gcmd_q <= gcmd_value;
      gcfg_q <= gcfg_d;
      if (gcmd_state_q == GCMD_WAIT && cmd_resp_valid_i && gcmd_q.cmd == CMD_READ) begin
        grd_cfg_q <= '{
            epoch: cmd_resp_i.entry.epoch,
            sense: cmd_resp_i.entry.sense,
            timeout_sel: cmd_resp_i.entry.timeout_sel,
            tenant: cmd_resp_i.entry.tenant,
            op: cmd_resp_i.entry.op,
            root: cmd_resp_i.entry.root,
            child_mask: cmd_resp_i.entry.child_mask,
            member_mask: cmd_resp_i.entry.member_mask
        };
        grd_state_q <= '{
            deadline: cmd_resp_i.entry.deadline,
            armed: cmd_resp_i.entry.armed,
            child_arrived: cmd_resp_i.entry.child_arrived,
            counter: cmd_resp_i.entry.counter,
            cause: cmd_resp_i.entry.cause,
            state: cmd_resp_i.entry.state
        };
        grd_acc_q <= cmd_resp_i.entry.acc;
      end
    end
  end

  assign cmd_valid_o = gcmd_state_q == GCMD_ISSUE;

  assign cmd_event_o = cmd_event(GROUP_W'(gcmd_q.group), gcmd_q.cmd, gcfg_q);

  // fault status
  always_comb begin
    fault_set = '0;
    fault_set[FAULT_LINK_LSB+:NUM_PORTS] = link_down_i;
    fault_set[FAULT_TIMEOUT] = timeout_abort_i;
    fault_set[FAULT_PROTOCOL] = proto_err_i;
    fault_set[FAULT_FAILOVER] = BACKUP_EN && failover_i;
    fault_set[FAULT_ROUTE_LOST] = BACKUP_EN && route_lost_i;
    fault_clear = (write_ok && write_decode.sel == SEL_FAULT) ? w_data_q[FAULT_W-1:0] : '0;
    fault_d = ((fault_q & ~fault_clear) | fault_set) & FAULT_DEFINED;
  end

  assign irq_o = |(fault_q & irq_en_q);

  // link retrain pulses
  always_comb begin
    link_retrain_d = '0;
    if (write_ok && write_decode.sel == SEL_LINK_CTRL && w_data_q[LINK_RETRAIN_BIT]) begin
      link_retrain_d[write_decode.index] = 1'b1;
    end
  end

  // configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
      irq_en_q <= '0;
      prescale_q <= PRESCALE_RESET;
      timeout_q <= {NUM_TIMEOUTS{TIMEOUT_RESET}};
      link_timing_q <= '{
          replay_timer: REPLAY_TIMER_RESET,
          retry_limit: RETRY_LIMIT_RESET,
          keepalive: KEEPALIVE_RESET,
          idle_down: IDLE_DOWN_RESET
      };
      stale_count_q <= '0;
      proto_count_q <= '0;
      timeout_count_q <= '0;
      link_enable_q <= '0;
      link_retrain_q <= '0;
    end else begin
      fault_q <= fault_d;
      link_retrain_q <= link_retrain_d;
      stale_count_q <= count_next(
          stale_count_q, write_ok && write_decode.sel == SEL_STALE_COUNT, stale_i
      );
      proto_count_q <= count_next(
          proto_count_q, write_ok && write_decode.sel == SEL_PROTO_COUNT, proto_err_i
      );
      timeout_count_q <= count_next(
          timeout_count_q, write_ok && write_decode.sel == SEL_TIMEOUT_COUNT, timeout_abort_i
      );
      if (write_ok) begin
        unique case (write_decode.sel)
          SEL_IRQ_EN: irq_en_q <= w_data_q[FAULT_W-1:0] & FAULT_DEFINED;
          SEL_PRESCALE: prescale_q <= prescale_value;
          SEL_TIMEOUT: timeout_q[write_decode.index] <= timeout_value;
          SEL_REPLAY_TIMER: link_timing_q.replay_timer <= w_data_q[LINK_TIMER_W-1:0];
          SEL_RETRY_LIMIT: link_timing_q.retry_limit <= w_data_q[RETRY_LIMIT_W-1:0];
          SEL_KEEPALIVE: link_timing_q.keepalive <= w_data_q[LINK_TIMER_W-1:0];
          SEL_IDLE_DOWN: link_timing_q.idle_down <= w_data_q[LINK_TIMER_W-1:0];
          SEL_LINK_CTRL: link_enable_q[write_decode.index] <= w_data_q[LINK_ENABLE_BIT];
          default: ;
        endcase
      end
    end
  end

  // the route register is kept by the failover unit
  assign route_write_o = BACKUP_EN && write_ok && write_decode.sel == SEL_ROUTE;
  assign route_value_o = w_data_q[ROUTE_BIT];
  assign prescale_o = prescale_q;
  assign timeout_o = timeout_q;
  assign link_retrain_o = link_retrain_q;

  assign link_timing_o = link_timing_q;

  // the hub sets hold_down from the port's fault sweep
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      link_cfg_o[port] = '{enable: link_enable_q[port], hold_down: 1'b0};
    end
  end

  // read path
  assign read_decode = decode(ar_addr_q);
  assign read_move   = ar_full_q && (!rvalid_q || cfg_rready_i);

  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    unique case (read_decode.sel)
      SEL_ID: read_data = HUB_ID;
      SEL_BUILD: begin
        read_data[BUILD_GROUPS_LSB+:BUILD_GROUPS_W] = BUILD_GROUPS_W'(NUM_GROUPS);
        read_data[BUILD_MEMBERS_LSB+:BUILD_MEMBERS_W] = BUILD_MEMBERS_W'(NUM_MEMBERS);
        read_data[BUILD_FP32_BIT] = FP32_EN;
        read_data[BUILD_BACKUP_BIT] = BACKUP_EN;
      end
      SEL_STATUS: begin
        read_data[STATUS_INIT_BIT] = init_done_i;
        read_data[STATUS_ROUTE_BIT] = BACKUP_EN && route_i;
        read_data[STATUS_SWEEP_BIT] = sweep_busy_i;
        read_data[STATUS_DRAIN_BIT] = drain_busy_i;
        read_data[STATUS_QUIESCE_FULL_BIT] = quiesce_full_i;
      end
      SEL_ROUTE: read_data[ROUTE_BIT] = BACKUP_EN && route_i;
      SEL_FAULT: read_data[FAULT_W-1:0] = fault_q;
      SEL_IRQ_EN: read_data[FAULT_W-1:0] = irq_en_q;
      SEL_PRESCALE: read_data[PRESCALE_W-1:0] = prescale_q;
      SEL_TIMEOUT: read_data[TICK_W-1:0] = timeout_q[read_decode.index];
      SEL_REPLAY_TIMER: read_data[LINK_TIMER_W-1:0] = link_timing_q.replay_timer;
      SEL_RETRY_LIMIT: read_data[RETRY_LIMIT_W-1:0] = link_timing_q.retry_limit;
      SEL_KEEPALIVE: read_data[LINK_TIMER_W-1:0] = link_timing_q.keepalive;
      SEL_IDLE_DOWN: read_data[LINK_TIMER_W-1:0] = link_timing_q.idle_down;
      SEL_STALE_COUNT: read_data[COUNTER_W-1:0] = stale_count_q;
      SEL_PROTO_COUNT: read_data[COUNTER_W-1:0] = proto_count_q;
      SEL_TIMEOUT_COUNT: read_data[COUNTER_W-1:0] = timeout_count_q;
      SEL_LINK_CTRL: read_data[LINK_ENABLE_BIT] = link_enable_q[read_decode.index];
      SEL_LINK_STATUS: begin
        read_data[LINK_STATE_LSB+:$bits(link_state_e)] = link_status_i[read_decode.index].state;
        read_data[LINK_ALIGNED_BIT] = link_status_i[read_decode.index].aligned;
        read_data[LINK_UP_BIT] = link_status_i[read_decode.index].link_up;
        read_data[LINK_HELD_BIT] = link_status_i[read_decode.index].held;
      end
      SEL_LINK_CRC_ERR: read_data[LINK_COUNT_W-1:0] = link_status_i[read_decode.index].crc_errors;
      SEL_LINK_REPLAYS: read_data[LINK_COUNT_W-1:0] = link_status_i[read_decode.index].replays;
      SEL_GCMD: begin
        read_data[GCMD_GROUP_LSB+:FLIT_GROUP_W] = gcmd_q.group;
        read_data[GCMD_CMD_LSB+:$bits(cmd_e)]   = gcmd_q.cmd;
      end
      SEL_GCFG_MASK_LO: read_data = mask_half(gcfg_q.member_mask, 1'b0);
      SEL_GCFG_MASK_HI: read_data = mask_half(gcfg_q.member_mask, 1'b1);
      SEL_GCFG: read_data = gcfg_word(gcfg_q);
      SEL_GRD_MASK_LO: read_data = mask_half(grd_cfg_q.member_mask, 1'b0);
      SEL_GRD_MASK_HI: read_data = mask_half(grd_cfg_q.member_mask, 1'b1);
      SEL_GRD_CFG: read_data = gcfg_word(grd_cfg_q);
      SEL_GRD_STATE: read_data = grd_state_word(grd_state_q);
      SEL_GRD_ACC_LO: read_data = grd_acc_q[LITE_DATA_W-1:0];
      SEL_GRD_ACC_HI: read_data = grd_acc_q[DATA_W-1:LITE_DATA_W];
      default: read_hit = 1'b0;
    endcase
  end

  always_comb begin
    ar_full_d = ar_full_q;
    rvalid_d  = rvalid_q;
    if (rvalid_q && cfg_rready_i) rvalid_d = 1'b0;
    if (read_move) begin
      ar_full_d = 1'b0;
      rvalid_d  = 1'b1;
    end
    if (cfg_arvalid_i && cfg_arready_o) ar_full_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= AXI_OKAY;
    end else begin
      ar_full_q <= ar_full_d;
      rvalid_q  <= rvalid_d;
      if (read_move) begin
        rdata_q <= read_data;
        rresp_q <= read_hit ? AXI_OKAY : AXI_SLVERR;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_arvalid_i && cfg_arready_o) ar_addr_q <= cfg_araddr_i;
  end

  // slave handshakes
  `DDB_ASSERT(a_b_hold, cfg_bvalid_o && !cfg_bready_i |=> cfg_bvalid_o && $stable(cfg_bresp_o))
  `DDB_ASSERT(a_r_hold, cfg_rvalid_o && !cfg_rready_i |=> cfg_rvalid_o && $stable(cfg_rdata_o))
  `DDB_ASSERT(a_r_resp_hold, cfg_rvalid_o && !cfg_rready_i |=> $stable(cfg_rresp_o))
  `DDB_ASSERT(a_r_error_zero, cfg_rvalid_o && cfg_rresp_o != AXI_OKAY |-> cfg_rdata_o == '0)
  `DDB_ASSERT_KNOWN(a_bvalid_known, cfg_bvalid_o)
  `DDB_ASSERT_KNOWN(a_rvalid_known, cfg_rvalid_o)
  `DDB_ASSERT_KNOWN(a_cmd_valid_known, cmd_valid_o)
  `DDB_ASSERT_KNOWN(a_irq_known, irq_o)
  `DDB_ASSERT_KNOWN(a_route_write_known, route_write_o)

  // master handshakes
  `DDB_ASSERT(a_aw_hold, cfg_awvalid_i && !cfg_awready_o |=> cfg_awvalid_i && $stable(cfg_awaddr_i))
  `DDB_ASSERT(a_w_hold, cfg_wvalid_i && !cfg_wready_o |=> cfg_wvalid_i && $stable(cfg_wdata_i))
  `DDB_ASSERT(a_w_strb_hold, cfg_wvalid_i && !cfg_wready_o |=> $stable(cfg_wstrb_i))
  `DDB_ASSERT(a_ar_hold, cfg_arvalid_i && !cfg_arready_o |=> cfg_arvalid_i && $stable(cfg_araddr_i))

  // command handshake
  `DDB_ASSERT(a_cmd_hold, cmd_valid_o && !cmd_pop_i |=> cmd_valid_o && $stable(cmd_event_o))
  `DDB_ASSERT(a_cmd_pop_valid, cmd_pop_i |-> cmd_valid_o)
  `DDB_ASSERT(a_cmd_resp_waiting, cmd_resp_valid_i |-> gcmd_state_q == GCMD_WAIT)
  `DDB_ASSERT(a_cmd_group_range, cmd_valid_o |-> 32'(cmd_event_o.group) < NUM_GROUPS)

  // invariants
  `DDB_ASSERT(a_retrain_pulse, |link_retrain_o |=> link_retrain_o == '0)
  `DDB_ASSERT(a_b_not_while_cmd, gcmd_state_q != GCMD_IDLE |-> !cfg_bvalid_o)
  `DDB_ASSERT(a_route_write_once, route_write_o |-> bvalid_d && !bvalid_q)
  if (!BACKUP_EN) begin : g_no_backup
    `DDB_ASSERT(a_route_fixed, !route_write_o)
    `DDB_ASSERT(a_no_route_faults, !fault_q[FAULT_FAILOVER] && !fault_q[FAULT_ROUTE_LOST])
  end

endmodule
