package ddb_pkg;

  // build selection
`ifdef DDB_SIZE_PNR
  localparam int unsigned NUM_GROUPS = 64;
  localparam int unsigned NUM_MEMBERS = 16;
`elsif DDB_SIZE_FORMAL
  localparam int unsigned NUM_GROUPS = 4;
  localparam int unsigned NUM_MEMBERS = 4;
`else
  localparam int unsigned NUM_GROUPS = 256;
  localparam int unsigned NUM_MEMBERS = 64;
`endif

`ifdef DDB_NO_FP32
  localparam bit FP32_EN = 1'b0;
`else
  localparam bit FP32_EN = 1'b1;
`endif

`ifdef DDB_NO_BACKUP
  localparam bit BACKUP_EN = 1'b0;
`else
  localparam bit BACKUP_EN = 1'b1;
`endif

  // widths
  localparam int unsigned GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned MEMBER_W = (NUM_MEMBERS > 1) ? $clog2(NUM_MEMBERS) : 1;
  localparam int unsigned MEMBER_IDX_W = 6;
  localparam int unsigned FLIT_GROUP_W = 8;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned FP_W = 32;
  localparam int unsigned TENANT_W = 4;
  localparam int unsigned EPOCH_W = 3;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned CREDIT_W = 4;
  localparam int unsigned OP_W = 4;
  localparam int unsigned TICK_W = 12;
  localparam int unsigned TIMEOUT_SEL_W = 2;
  localparam int unsigned NUM_TIMEOUTS = 3;
  localparam int unsigned PRESCALE_W = 24;

  // ports
  localparam int unsigned NUM_CHILDREN = 4;
  localparam int unsigned NUM_PORTS = 6;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned PORT_PARENT = 4;
  localparam int unsigned PORT_BACKUP = 5;

  // sources of one episode: every member plus every child
  localparam int unsigned COUNT_W = $clog2(NUM_MEMBERS + NUM_CHILDREN + 1);

  // link
  localparam int unsigned PHY_W = 32;
  localparam int unsigned FLIT_BEATS = 4;
  localparam int unsigned REPLAY_DEPTH = 8;
  localparam int unsigned RX_DEPTH = 8;
  localparam int unsigned SLOT_W = $clog2(REPLAY_DEPTH + 1);
  localparam int unsigned LINK_TIMER_W = 16;
  localparam int unsigned LINK_COUNT_W = 16;
  localparam int unsigned RETRY_LIMIT_W = 8;
  // cycles an owed NULL may wait behind a NULL hold
  localparam int unsigned NULL_HOLD_MAX = 12;
  // the type field of the marker reads FLIT_TRAIN
  localparam logic [PHY_W-1:0] TRAIN_MARKER = 32'h1DB5_7A1E;

  // arrival port
  localparam int unsigned ARR_OUTSTANDING = 16;
  localparam int unsigned ARR_TAG_W = $clog2(ARR_OUTSTANDING);
  localparam int unsigned ARR_WAITING_MAX = 2;

  // group table and engine
  localparam int unsigned SRAM_W = 256;
  localparam int unsigned DJ_DEPTH = 4;
  localparam int unsigned DJ_FREE_W = $clog2(DJ_DEPTH + 1);

  // result and fold table: one result row, then one fold row, per member slot
  localparam int unsigned TABLE_ROWS = 2 * NUM_MEMBERS;
  localparam int unsigned TABLE_WAIT_MAX = 4;

  // fold sequencer: work items in flight and finished episodes on their top tree
  localparam int unsigned FOLD_ITEMS = 3;
  localparam int unsigned FOLD_ITEM_FREE_W = $clog2(FOLD_ITEMS + 1);
  localparam int unsigned FOLD_DONE = 1;
  localparam int unsigned FOLD_DONE_FREE_W = $clog2(FOLD_DONE + 1);
  localparam int unsigned FOLD_LEVELS = (NUM_MEMBERS > 1) ? $clog2(NUM_MEMBERS) : 1;
  localparam int unsigned FOLD_LEVEL_W = $clog2(FOLD_LEVELS + 1);
  // low bits of the sibling representative at every level, j bits at level j
  localparam int unsigned FOLD_REPS_W = (FOLD_LEVELS > 1) ? FOLD_LEVELS * (FOLD_LEVELS - 1) / 2 : 1;

  // sources still missing after an engine event, as the scheduler sees them (0 to 3, or more)
  localparam int unsigned MISSING_W = 2;

  // timeout scan
  localparam int unsigned SCAN_FORCE_CYCLES = 64;
  // a forced check can wait one more slot behind an event on its own group
  localparam int unsigned SCAN_GAP_MAX = SCAN_FORCE_CYCLES + 4;
  localparam int unsigned PRESCALE_MIN = (NUM_GROUPS * SCAN_GAP_MAX + 1023) / 1024;
  localparam int unsigned TIMEOUT_MIN = 1;
  localparam int unsigned TIMEOUT_MAX = 2047;

  // AXI4 arrival slave
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 16;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_USER_W = MEMBER_IDX_W + TENANT_W;
  localparam logic [AXI_ADDR_W-1:0] ADDR_ARRIVE = 16'h0000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_WAIT = 16'h0800;
  localparam logic [AXI_ADDR_W-1:0] ADDR_RESULT = 16'h1000;
  localparam logic [AXI_ADDR_W-1:0] ADDR_STATUS = 16'h1008;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  typedef struct packed {
    logic [TENANT_W-1:0]     tenant;
    logic [MEMBER_IDX_W-1:0] member;
  } axi_user_t;

  // AXI4-Lite configuration slave
  localparam int unsigned LITE_ADDR_W = 12;
  localparam int unsigned LITE_DATA_W = 32;
  localparam logic [LITE_DATA_W-1:0] HUB_ID = 32'hDDB0_0001;

  localparam logic [LITE_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [LITE_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [LITE_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [LITE_ADDR_W-1:0] REG_ROUTE = 12'h00C;
  localparam logic [LITE_ADDR_W-1:0] REG_FAULT = 12'h010;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_EN = 12'h014;
  localparam logic [LITE_ADDR_W-1:0] REG_PRESCALE = 12'h020;
  localparam logic [LITE_ADDR_W-1:0] REG_TIMEOUT0 = 12'h024;
  localparam logic [LITE_ADDR_W-1:0] REG_TIMEOUT1 = 12'h028;
  localparam logic [LITE_ADDR_W-1:0] REG_TIMEOUT2 = 12'h02C;
  localparam logic [LITE_ADDR_W-1:0] REG_REPLAY_TIMER = 12'h030;
  localparam logic [LITE_ADDR_W-1:0] REG_RETRY_LIMIT = 12'h034;
  localparam logic [LITE_ADDR_W-1:0] REG_KEEPALIVE = 12'h038;
  localparam logic [LITE_ADDR_W-1:0] REG_IDLE_DOWN = 12'h03C;
  localparam logic [LITE_ADDR_W-1:0] REG_STALE_COUNT = 12'h040;
  localparam logic [LITE_ADDR_W-1:0] REG_PROTO_COUNT = 12'h044;
  localparam logic [LITE_ADDR_W-1:0] REG_TIMEOUT_COUNT = 12'h048;
  localparam logic [LITE_ADDR_W-1:0] REG_LINK_BASE = 12'h080;
  localparam logic [LITE_ADDR_W-1:0] REG_LINK_STRIDE = 12'h010;
  localparam logic [LITE_ADDR_W-1:0] REG_LINK_CTRL = 12'h000;
  localparam logic [LITE_ADDR_W-1:0] REG_LINK_STATUS = 12'h004;
  localparam logic [LITE_ADDR_W-1:0] REG_LINK_CRC_ERR = 12'h008;
  localparam logic [LITE_ADDR_W-1:0] REG_LINK_REPLAYS = 12'h00C;
  localparam logic [LITE_ADDR_W-1:0] REG_GCMD = 12'h100;
  localparam logic [LITE_ADDR_W-1:0] REG_GCFG_MASK_LO = 12'h104;
  localparam logic [LITE_ADDR_W-1:0] REG_GCFG_MASK_HI = 12'h108;
  localparam logic [LITE_ADDR_W-1:0] REG_GCFG = 12'h10C;
  localparam logic [LITE_ADDR_W-1:0] REG_GRD_MASK_LO = 12'h110;
  localparam logic [LITE_ADDR_W-1:0] REG_GRD_MASK_HI = 12'h114;
  localparam logic [LITE_ADDR_W-1:0] REG_GRD_CFG = 12'h118;
  localparam logic [LITE_ADDR_W-1:0] REG_GRD_STATE = 12'h11C;
  localparam logic [LITE_ADDR_W-1:0] REG_GRD_ACC_LO = 12'h120;
  localparam logic [LITE_ADDR_W-1:0] REG_GRD_ACC_HI = 12'h124;

  // register reset values
  localparam logic [PRESCALE_W-1:0] PRESCALE_RESET = 24'd256;
  localparam logic [TICK_W-1:0] TIMEOUT_RESET = 12'd1000;
  localparam logic [LINK_TIMER_W-1:0] REPLAY_TIMER_RESET = 16'd96;
  localparam logic [RETRY_LIMIT_W-1:0] RETRY_LIMIT_RESET = 8'd4;
  localparam logic [LINK_TIMER_W-1:0] KEEPALIVE_RESET = 16'd128;
  localparam logic [LINK_TIMER_W-1:0] IDLE_DOWN_RESET = 16'd1024;

  // fault status bits
  localparam int unsigned FAULT_LINK_LSB = 0;
  localparam int unsigned FAULT_TIMEOUT = 8;
  localparam int unsigned FAULT_PROTOCOL = 9;
  localparam int unsigned FAULT_FAILOVER = 10;
  localparam int unsigned FAULT_ROUTE_LOST = 11;
  localparam int unsigned FAULT_W = 12;

  // reduction operators
  typedef enum logic [OP_W-1:0] {
    OP_NONE  = 4'd0,
    OP_ADD   = 4'd1,
    OP_MIN_S = 4'd2,
    OP_MIN_U = 4'd3,
    OP_MAX_S = 4'd4,
    OP_MAX_U = 4'd5,
    OP_AND   = 4'd6,
    OP_OR    = 4'd7,
    OP_XOR   = 4'd8,
    OP_FADD  = 4'd9,
    OP_FMAX  = 4'd10,
    OP_BADD  = 4'd11,
    OP_BMAX  = 4'd12,
    OP_HADD  = 4'd13,
    OP_HMAX  = 4'd14
  } op_e;

  // format of a fold operator's operands, partials and sums
  typedef enum logic [1:0] {
    FOLD_NONE = 2'd0,
    FOLD_F32  = 2'd1,
    FOLD_BF16 = 2'd2,
    FOLD_F16  = 2'd3
  } fold_fmt_e;

  localparam logic [FP_W-1:0] FP_QNAN = 32'h7FC0_0000;
  localparam logic [FP_W-1:0] FP_NEG_ZERO = 32'h8000_0000;
  localparam logic [FP_W-1:0] FP_NEG_INF = 32'hFF80_0000;

  // bfloat16 and binary16 values sit in operand bits [15:0]
  localparam int unsigned HALF_W = 16;
  localparam logic [HALF_W-1:0] HALF_NEG_ZERO = 16'h8000;
  localparam logic [HALF_W-1:0] BF16_QNAN = 16'h7FC0;
  localparam logic [HALF_W-1:0] BF16_NEG_INF = 16'hFF80;
  localparam logic [HALF_W-1:0] F16_QNAN = 16'h7E00;
  localparam logic [HALF_W-1:0] F16_NEG_INF = 16'hFC00;

  // the operator of a group or a flit names the fold format, whatever the build
  function automatic fold_fmt_e op_fold_fmt(op_e op);
    unique case (op)
      OP_FADD: op_fold_fmt = FOLD_F32;
      OP_BADD: op_fold_fmt = FOLD_BF16;
      OP_HADD: op_fold_fmt = FOLD_F16;
      default: op_fold_fmt = FOLD_NONE;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] op_identity(op_e op);
    unique case (op)
      OP_MIN_S: op_identity = {1'b0, {(DATA_W - 1) {1'b1}}};
      OP_MIN_U: op_identity = '1;
      OP_MAX_S: op_identity = {1'b1, {(DATA_W - 1) {1'b0}}};
      OP_AND:   op_identity = '1;
      OP_FADD:  op_identity = {{(DATA_W - FP_W) {1'b0}}, FP_NEG_ZERO};
      OP_FMAX:  op_identity = {{(DATA_W - FP_W) {1'b0}}, FP_NEG_INF};
      OP_BADD, OP_HADD: op_identity = {{(DATA_W - HALF_W) {1'b0}}, HALF_NEG_ZERO};
      OP_BMAX:  op_identity = {{(DATA_W - HALF_W) {1'b0}}, BF16_NEG_INF};
      OP_HMAX:  op_identity = {{(DATA_W - HALF_W) {1'b0}}, F16_NEG_INF};
      default:  op_identity = '0;
    endcase
  endfunction

  function automatic logic op_supported(op_e op);
    unique case (op)
      OP_NONE, OP_ADD, OP_MIN_S, OP_MIN_U, OP_MAX_S, OP_MAX_U, OP_AND, OP_OR, OP_XOR:
      op_supported = 1'b1;
      OP_FADD, OP_FMAX, OP_BADD, OP_BMAX, OP_HADD, OP_HMAX: op_supported = FP32_EN;
      default: op_supported = 1'b0;
    endcase
  endfunction

  // group table entry
  typedef enum logic [2:0] {
    GS_DISABLED  = 3'd0,
    GS_ACTIVE    = 3'd1,
    GS_ABORTED   = 3'd2,
    GS_QUIESCING = 3'd3,
    GS_QUIESCED  = 3'd4
  } gstate_e;

  typedef enum logic [1:0] {
    CAUSE_TIMEOUT  = 2'd0,
    CAUSE_LINK     = 2'd1,
    CAUSE_REMOTE   = 2'd2,
    CAUSE_RECONFIG = 2'd3
  } cause_e;

  typedef struct packed {
    logic [DATA_W-1:0]        park;
    logic [DATA_W-1:0]        acc;
    logic [TICK_W-1:0]        deadline;
    logic                     armed;
    logic [NUM_CHILDREN-1:0]  child_arrived;
    logic [COUNT_W-1:0]       counter;
    logic [EPOCH_W-1:0]       epoch;
    logic                     sense;
    cause_e                   cause;
    gstate_e                  state;
    logic [TIMEOUT_SEL_W-1:0] timeout_sel;
    logic [TENANT_W-1:0]      tenant;
    op_e                      op;
    logic                     root;
    logic [NUM_CHILDREN-1:0]  child_mask;
    logic [NUM_MEMBERS-1:0]   member_mask;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned ENTRY_PAD_W = SRAM_W - ENTRY_W;

  // software view of a group's configuration
  typedef struct packed {
    logic [EPOCH_W-1:0]       epoch;
    logic                     sense;
    logic [TIMEOUT_SEL_W-1:0] timeout_sel;
    logic [TENANT_W-1:0]      tenant;
    op_e                      op;
    logic                     root;
    logic [NUM_CHILDREN-1:0]  child_mask;
    logic [NUM_MEMBERS-1:0]   member_mask;
  } gcfg_t;

  typedef enum logic [3:0] {
    CMD_NOP       = 4'd0,
    CMD_WRITE     = 4'd1,
    CMD_READ      = 4'd2,
    CMD_ENABLE    = 4'd3,
    CMD_DISABLE   = 4'd4,
    CMD_QUIESCE   = 4'd5,
    CMD_REENABLE  = 4'd6,
    CMD_REARM     = 4'd7,
    CMD_SET_EPOCH = 4'd8
  } cmd_e;

  // flits: beat 0 the header, beats 1 and 2 the rest of the operand with ack and credit last, beat 3 the CRC
  typedef enum logic [3:0] {
    FLIT_NULL    = 4'd0,
    FLIT_TRAIN   = 4'd1,
    FLIT_NAK     = 4'd2,
    FLIT_ARRIVE  = 4'd3,
    FLIT_RELEASE = 4'd4,
    FLIT_ABORT   = 4'd5
  } flit_type_e;

  localparam int unsigned FLIT_OPERAND_LO_W = 8;
  localparam int unsigned FLIT_OPERAND_MID_W = PHY_W;
  localparam int unsigned FLIT_OPERAND_HI_W = DATA_W - FLIT_OPERAND_LO_W - FLIT_OPERAND_MID_W;

  typedef struct packed {
    flit_type_e                   ftype;
    logic [FLIT_GROUP_W-1:0]      group;
    logic                         sense;
    logic [EPOCH_W-1:0]           epoch;
    op_e                          op;
    logic [SEQ_W-1:0]             seq;
    logic [FLIT_OPERAND_LO_W-1:0] operand_lo;
  } flit_beat0_t;

  typedef struct packed {
    logic [FLIT_OPERAND_HI_W-1:0] operand_hi;
    logic [SEQ_W-1:0]             ack;
    logic [CREDIT_W-1:0]          credit;
  } flit_beat2_t;

  // beat 1 carries operand[39:8]
  localparam int unsigned FLIT_HEADER_BEAT = 0;
  localparam int unsigned FLIT_MID_BEAT = 1;
  localparam int unsigned FLIT_TAIL_BEAT = 2;
  localparam int unsigned FLIT_CRC_BEAT = 3;

  // a receiving hub may take a message on its header; the link decides the message in the
  // RX_EARLY_LAG-th cycle after the pop, when the engine also takes the operand
  localparam int unsigned RX_EARLY_LAG = 3;

  // TRAIN flags in beat 1; NULL and NAK carry only the echo
  localparam int unsigned TRAIN_ALIGNED = 0;
  localparam int unsigned TRAIN_SEEN_ALIGNED = 1;
  localparam int unsigned TRAIN_SESSION = 2;
  localparam int unsigned TRAIN_ECHO = 3;
  localparam int unsigned TRAIN_FLAGS = 4;

  // a sequenced message as units hand it to and take it from a link
  typedef struct packed {
    flit_type_e              ftype;
    logic [FLIT_GROUP_W-1:0] group;
    logic                    sense;
    logic [EPOCH_W-1:0]      epoch;
    op_e                     op;
    logic [DATA_W-1:0]       operand;
  } msg_t;

  // a received body beat as the receive store sees it, every lane at its own place in the message
  function automatic msg_t flit_beat_msg(logic [PHY_W-1:0] beat);
    // sequence number, ack and credit are not part of the message
    /* verilator lint_off UNUSEDSIGNAL */
    flit_beat0_t header;
    flit_beat2_t tail;
    /* verilator lint_on UNUSEDSIGNAL */
    msg_t msg;
    header = flit_beat0_t'(beat);
    tail = flit_beat2_t'(beat);
    msg.ftype = header.ftype;
    msg.group = header.group;
    msg.sense = header.sense;
    msg.epoch = header.epoch;
    msg.op = header.op;
    msg.operand = {tail.operand_hi, beat, header.operand_lo};
    return msg;
  endfunction

  typedef enum logic [1:0] {
    LINK_DOWN   = 2'd0,
    LINK_TRAIN  = 2'd1,
    LINK_ACTIVE = 2'd2
  } link_state_e;

  // per port
  typedef struct packed {
    logic enable;
    logic hold_down;
  } link_cfg_t;

  // one set for the hub
  typedef struct packed {
    logic [LINK_TIMER_W-1:0]  replay_timer;
    logic [RETRY_LIMIT_W-1:0] retry_limit;
    logic [LINK_TIMER_W-1:0]  keepalive;
    logic [LINK_TIMER_W-1:0]  idle_down;
  } link_timing_t;

  typedef struct packed {
    link_state_e             state;
    logic                    aligned;
    logic                    link_up;
    logic                    held;
    logic [LINK_COUNT_W-1:0] crc_errors;
    logic [LINK_COUNT_W-1:0] replays;
  } link_status_t;

  // member outcome, as software reads it in the status word
  typedef enum logic [3:0] {
    OUT_NONE           = 4'd0,
    OUT_RELEASED       = 4'd1,
    OUT_ABORT_TIMEOUT  = 4'd2,
    OUT_ABORT_LINK     = 4'd3,
    OUT_ABORT_REMOTE   = 4'd4,
    OUT_ABORT_RECONFIG = 4'd5,
    OUT_REF_TENANT     = 4'd8,
    OUT_REF_MEMBER     = 4'd9,
    OUT_REF_DISABLED   = 4'd10,
    OUT_REF_ABORTED    = 4'd11,
    OUT_REF_QUIESCED   = 4'd12,
    OUT_REF_MARKED     = 4'd13
  } outcome_e;

  function automatic outcome_e abort_outcome(cause_e cause);
    unique case (cause)
      CAUSE_TIMEOUT: abort_outcome = OUT_ABORT_TIMEOUT;
      CAUSE_LINK: abort_outcome = OUT_ABORT_LINK;
      CAUSE_REMOTE: abort_outcome = OUT_ABORT_REMOTE;
      default: abort_outcome = OUT_ABORT_RECONFIG;
    endcase
  endfunction

  // status word of a member, read at ADDR_STATUS
  typedef struct packed {
    logic [39:0]             reserved;
    logic [TENANT_W-1:0]     tenant;
    logic                    wake;
    logic                    waiting;
    logic                    counted;
    logic                    pending;
    outcome_e                outcome;
    logic                    sense;
    logic [EPOCH_W-1:0]      epoch;
    logic [FLIT_GROUP_W-1:0] group;
  } member_status_t;

  // engine events
  typedef enum logic [2:0] {
    EV_ARRIVE = 3'd0,
    EV_MSG    = 3'd1,
    EV_CHECK  = 3'd2,
    EV_SWEEP  = 3'd3,
    EV_CMD    = 3'd4
  } ev_kind_e;

  // a local arrival as the arrival port queues it
  typedef struct packed {
    logic [MEMBER_IDX_W-1:0] member;
    logic [TENANT_W-1:0]     tenant;
    logic                    waiting;
    logic                    marked;
    logic [ARR_TAG_W-1:0]    tag;
    logic [DATA_W-1:0]       operand;
  } arrival_t;

  // control fields of an event, one set per kind, with the operand or member mask in the payload
  typedef struct packed {
    logic [MEMBER_IDX_W-1:0] member;
    logic [TENANT_W-1:0]     tenant;
    logic                    waiting;
    logic                    marked;
    logic [ARR_TAG_W-1:0]    tag;
    logic                    fold;
  } ev_arrival_t;

  // a receive store keeps only the fold format of a flit's operator
  typedef struct packed {
    flit_type_e         ftype;
    logic               sense;
    logic [EPOCH_W-1:0] epoch;
    fold_fmt_e          fmt;
    logic               out_of_range;
  } ev_msg_t;

  typedef struct packed {
    cmd_e                     cmd;
    logic [EPOCH_W-1:0]       epoch;
    logic                     sense;
    logic [TIMEOUT_SEL_W-1:0] timeout_sel;
    logic [TENANT_W-1:0]      tenant;
    op_e                      op;
    logic                     root;
    logic [NUM_CHILDREN-1:0]  child_mask;
  } ev_cmd_t;

  localparam int unsigned EV_ARRIVAL_W = $bits(ev_arrival_t);
  localparam int unsigned EV_MSG_W = $bits(ev_msg_t);
  localparam int unsigned EV_CMD_W = $bits(ev_cmd_t);
  localparam int unsigned EV_CTRL_W = (EV_ARRIVAL_W > EV_CMD_W) ?
      ((EV_ARRIVAL_W > EV_MSG_W) ? EV_ARRIVAL_W : EV_MSG_W) :
      ((EV_CMD_W > EV_MSG_W) ? EV_CMD_W : EV_MSG_W);

  // an early message is granted on its header, and its operand is taken at s2
  typedef struct packed {
    ev_kind_e             kind;
    logic [GROUP_W-1:0]   group;
    logic [PORT_W-1:0]    port;
    logic                 early;
    logic [EV_CTRL_W-1:0] ctrl;
    logic [DATA_W-1:0]    payload;
  } event_t;

  function automatic event_t arrival_event(logic [GROUP_W-1:0] group, arrival_t arrival);
    ev_arrival_t fields;
    event_t event_out;
    fields = '0;
    fields.member = arrival.member;
    fields.tenant = arrival.tenant;
    fields.waiting = arrival.waiting;
    fields.marked = arrival.marked;
    fields.tag = arrival.tag;
    event_out = '0;
    event_out.kind = EV_ARRIVE;
    event_out.group = group;
    event_out.ctrl = EV_CTRL_W'(fields);
    event_out.payload = arrival.operand;
    return event_out;
  endfunction

  function automatic event_t cmd_event(logic [GROUP_W-1:0] group, cmd_e cmd, gcfg_t cfg);
    ev_cmd_t fields;
    event_t event_out;
    fields.cmd = cmd;
    fields.epoch = cfg.epoch;
    fields.sense = cfg.sense;
    fields.timeout_sel = cfg.timeout_sel;
    fields.tenant = cfg.tenant;
    fields.op = cfg.op;
    fields.root = cfg.root;
    fields.child_mask = cfg.child_mask;
    event_out = '0;
    event_out.kind = EV_CMD;
    event_out.group = group;
    event_out.ctrl = EV_CTRL_W'(fields);
    event_out.payload = DATA_W'(cfg.member_mask);
    return event_out;
  endfunction

  // operator of a fold format, for a message read from a link store and for the fold's own output
  function automatic op_e fold_op(fold_fmt_e fmt);
    unique case (fmt)
      FOLD_F32: fold_op = OP_FADD;
      FOLD_BF16: fold_op = OP_BADD;
      FOLD_F16: fold_op = OP_HADD;
      default: fold_op = OP_NONE;
    endcase
  endfunction

  // a group beyond GROUP_W is kept as a flag, so the engine can refuse it
  function automatic event_t msg_event(logic [PORT_W-1:0] port, logic early, msg_t msg);
    ev_msg_t fields;
    event_t event_out;
    fields.ftype = msg.ftype;
    fields.sense = msg.sense;
    fields.epoch = msg.epoch;
    fields.fmt = op_fold_fmt(msg.op);
    fields.out_of_range = 32'(msg.group) >= NUM_GROUPS;
    event_out = '0;
    event_out.kind = EV_MSG;
    event_out.group = msg.group[GROUP_W-1:0];
    event_out.port = port;
    event_out.early = early;
    event_out.ctrl = EV_CTRL_W'(fields);
    event_out.payload = msg.operand;
    return event_out;
  endfunction

  // engine decision on a local arrival
  typedef struct packed {
    logic [ARR_TAG_W-1:0]    tag;
    logic [MEMBER_IDX_W-1:0] member;
    logic                    counted;
    outcome_e                outcome;
    logic [GROUP_W-1:0]      group;
    logic [EPOCH_W-1:0]      epoch;
    logic                    sense;
  } arr_decision_t;

  // engine answer to a group command
  typedef struct packed {
    logic   ok;
    entry_t entry;
  } cmd_resp_t;

  // work for the release fan-out
  typedef enum logic {
    DJ_RELEASE = 1'b0,
    DJ_ABORT   = 1'b1
  } dj_kind_e;

  typedef struct packed {
    dj_kind_e                kind;
    logic [GROUP_W-1:0]      group;
    logic [EPOCH_W-1:0]      epoch;
    logic                    sense;
    outcome_e                outcome;
    logic                    local_members;
    logic [NUM_CHILDREN-1:0] child_ports;
    op_e                     op;
    logic [DATA_W-1:0]       result;
  } down_job_t;

  // work for the fold sequencer: a counted member operand, the completion of the episode, or both
  typedef struct packed {
    logic [GROUP_W-1:0]      group;
    logic [EPOCH_W-1:0]      epoch;
    logic                    sense;
    logic [NUM_MEMBERS-1:0]  member_mask;
    fold_fmt_e               fmt;
    logic                    count;
    logic [MEMBER_W-1:0]     member;
    logic [FP_W-1:0]         operand;
    logic                    complete;
    logic                    root;
    logic                    send;
    logic [NUM_CHILDREN-1:0] child_mask;
    logic [DATA_W-1:0]       acc;
    logic [DATA_W-1:0]       park;
  } fold_job_t;

  // episode of a fold row or work item
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic               sense;
  } fold_tag_t;

  // a complete tree node on its way to the root, with the member's sibling path
  typedef struct packed {
    fold_tag_t               tag;
    logic [FOLD_LEVEL_W-1:0] level;
    logic [MEMBER_W-1:0]     home;
    logic [FOLD_LEVELS-1:0]  present;
    logic [FOLD_REPS_W-1:0]  reps;
    fold_fmt_e               fmt;
    logic [FP_W-1:0]         value;
  } fold_item_t;

  // fold row of the result and fold table
  typedef struct packed {
    logic [DATA_W-FP_W-FOLD_LEVEL_W-$bits(fold_tag_t)-1:0] unused;
    fold_tag_t                                             tag;
    logic [FOLD_LEVEL_W-1:0]                               level;
    logic [FP_W-1:0]                                       value;
  } fold_row_t;

  // one-cycle write of the results of an episode into the member registers
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic               sense;
    logic               match_sense;
    outcome_e           outcome;
    logic [DATA_W-1:0]  result;
  } member_release_t;

  // per-member state of the arrival port, stored as separately gated fields
  localparam int unsigned RESULT_ROW_W = MEMBER_W;

  typedef struct packed {
    logic pending;
    logic counted;
    logic wake;
    logic row_valid;
  } member_flags_t;

  // written when an arrival is accepted, and not reset
  typedef struct packed {
    logic               waiting;
    logic [GROUP_W-1:0] group;
  } member_entry_t;

  // written when the engine counts the arrival
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic               sense;
  } member_episode_t;

  // one member as a read sees it
  typedef struct packed {
    member_flags_t           flags;
    outcome_e                outcome;
    member_entry_t           entry;
    member_episode_t         episode;
    logic [TENANT_W-1:0]     tenant;
    logic [RESULT_ROW_W-1:0] row;
  } member_view_t;

endpackage
