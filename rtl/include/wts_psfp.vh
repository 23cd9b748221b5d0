// Stream filter definitions

localparam integer WTS_NUM_FILTERS = 1024;
localparam integer WTS_NUM_SGATES = 64;
localparam integer WTS_SGATE_W = 6;
localparam integer WTS_NUM_METERS = 512;
localparam integer WTS_METER_W = 9;
localparam integer WTS_PMASK_W = 8;

// Filter entry as stored, the blocked latch is kept in flops
localparam integer WTS_FILTER_E_VALID_LSB = 0;
localparam integer WTS_FILTER_E_BLOCK_EN_LSB = 1;
localparam integer WTS_FILTER_E_PMASK_LSB = 2;
localparam integer WTS_FILTER_E_MAX_SDU_LSB = 10;
localparam integer WTS_FILTER_E_GATE_EN_LSB = 21;
localparam integer WTS_FILTER_E_GATE_ID_LSB = 22;
localparam integer WTS_FILTER_E_METER_EN_LSB = 28;
localparam integer WTS_FILTER_E_METER_ID_LSB = 29;
localparam integer WTS_FILTER_E_W = 38;

// Filter entry in TBL_DATA0..3
localparam integer WTS_FILTER_T_VALID_LSB = 0;
localparam integer WTS_FILTER_T_BLOCK_EN_LSB = 1;
localparam integer WTS_FILTER_T_BLOCKED_LSB = 2;
localparam integer WTS_FILTER_T_PMASK_LSB = 8;
localparam integer WTS_FILTER_T_MAX_SDU_LSB = 16;
localparam integer WTS_FILTER_T_GATE_ID_LSB = 32;
localparam integer WTS_FILTER_T_GATE_EN_LSB = 47;
localparam integer WTS_FILTER_T_METER_ID_LSB = 48;
localparam integer WTS_FILTER_T_METER_EN_LSB = 63;

// Register window of the stream gates, 0x40 bytes per gate
localparam integer WTS_SGATE_STRIDE_SHIFT = 6;
localparam [5:0] WTS_SGATE_REG_CTRL = 6'h00;
localparam [5:0] WTS_SGATE_REG_ADMIN_STATE = 6'h04;
localparam [5:0] WTS_SGATE_REG_ADMIN_LIST_LEN = 6'h08;
localparam [5:0] WTS_SGATE_REG_ADMIN_CYCLE_TIME = 6'h0C;
localparam [5:0] WTS_SGATE_REG_ADMIN_BASE_NS = 6'h10;
localparam [5:0] WTS_SGATE_REG_ADMIN_BASE_SEC_LO = 6'h14;
localparam [5:0] WTS_SGATE_REG_ADMIN_BASE_SEC_HI = 6'h18;
localparam [5:0] WTS_SGATE_REG_OPER_STATE = 6'h1C;
localparam [5:0] WTS_SGATE_REG_OPER_LIST_LEN = 6'h20;
localparam [5:0] WTS_SGATE_REG_OPER_CYCLE_TIME = 6'h24;
localparam [5:0] WTS_SGATE_REG_CHANGE_TIME_NS = 6'h28;
localparam [5:0] WTS_SGATE_REG_CHANGE_TIME_SEC_LO = 6'h2C;
localparam [5:0] WTS_SGATE_REG_CHANGE_TIME_SEC_HI = 6'h30;
localparam [5:0] WTS_SGATE_REG_STATUS = 6'h34;
localparam [5:0] WTS_SGATE_REG_CLOSE_CTRL = 6'h38;
localparam [5:0] WTS_SGATE_REG_CLOSE_STATUS = 6'h3C;

// CTRL, STATUS and gate state fields
localparam integer WTS_SGATE_CTRL_ENABLE = 0;
localparam integer WTS_SGATE_CTRL_CONFIG_CHANGE = 1;
localparam integer WTS_SGATE_STATUS_PENDING = 0;
localparam integer WTS_SGATE_STATUS_RUNNING = 1;
localparam integer WTS_SGATE_STATUS_KNOWN = 2;
localparam integer WTS_SGATE_STATUS_COPY_BACK = 3;
localparam integer WTS_SGATE_STATUS_HOLD = 4;
localparam integer WTS_SGATE_OPEN = 0;
localparam integer WTS_SGATE_IPV_VALID = 1;
localparam integer WTS_SGATE_IPV_LSB = 2;
localparam integer WTS_SGATE_STATE_W = 5;
localparam [4:0] WTS_SGATE_STATE_RESET = 5'b00001;

// Gate closing, same bit in CLOSE_CTRL (enable) and CLOSE_STATUS (latch)
localparam integer WTS_SGATE_CLOSE_INVALID_RX = 0;
localparam integer WTS_SGATE_CLOSE_OCTETS = 1;
localparam integer WTS_SGATE_CLOSE_W = 2;

// Gate list: 32 entries per gate, two banks
localparam integer WTS_SGATE_ENTRIES = 32;
localparam integer WTS_SGATE_ENTRY_W = 5;
localparam integer WTS_SGATE_LEN_W = 6;
localparam integer WTS_SGATE_TBL_OPER_BIT = 15;
localparam integer WTS_SGATE_LIST_ADDR_W = 12;

// List entry in TBL_DATA and in the list RAM: {octet limit 29, interval 30,
// state 5}. The limit fills the 64-bit word of the list macros.
localparam integer WTS_SGATE_T_STATE_LSB = 0;
localparam integer WTS_SGATE_T_INTERVAL_LSB = 32;
localparam integer WTS_SGATE_T_OCTETS_LSB = 64;
localparam integer WTS_SGATE_OCTETS_W = 29;
localparam integer WTS_SGATE_WORD_OCTETS_LSB = 35;
localparam integer WTS_SGATE_WORD_W = 64;

// Schedule time {seconds 48, nanoseconds 30}, ordered as one number
localparam integer WTS_SGATE_TIME_W = 78;
localparam integer WTS_SGATE_NS_W = 30;
localparam integer WTS_SGATE_SEC_W = 48;
localparam [29:0] WTS_SGATE_NS_PER_SEC = 30'd1000000000;
localparam [29:0] WTS_SGATE_NS_MAX = 30'd999999999;

// Next event of a gate: the low seconds and the nanoseconds of its time, an
// offset from the last boundary of 8 s. It compares with the time base while
// the two lie less than 4 s apart, so an event loaded 3 s or more ahead waits
// as far until its seconds come within 2 s.
localparam integer WTS_SGATE_SEC_LOW_W = 3;
localparam integer WTS_SGATE_NEXT_W = WTS_SGATE_SEC_LOW_W + WTS_SGATE_NS_W;
localparam [47:0] WTS_SGATE_FAR_SEC = 48'd3;
localparam [2:0] WTS_SGATE_RELOAD_SEC = 3'd2;

// Schedule limits in ns
localparam [29:0] WTS_SGATE_MIN_INTERVAL = 30'd2048;
localparam [29:0] WTS_SGATE_SETUP_NS = 30'd4096;

// Event kinds of the loaded event
localparam integer WTS_SGATE_KIND_W = 2;
localparam [1:0] WTS_SGATE_KIND_ENTRY = 2'd0;
localparam [1:0] WTS_SGATE_KIND_CYCLE = 2'd1;
localparam [1:0] WTS_SGATE_KIND_SWITCH = 2'd2;

// Flow meter rates, burst sizes and buckets. Buckets count 2^-10 bytes and
// every meter gets CIR and EIR added once per 512 slots.
localparam integer WTS_METER_RATE_W = 32;
localparam integer WTS_METER_BURST_W = 24;
localparam integer WTS_METER_FRAC_W = 10;
localparam integer WTS_METER_BUCKET_W = 34;
localparam integer WTS_METER_TBL_STATE_BIT = 15;

// Meter entry in TBL_DATA, configuration
localparam integer WTS_METER_T_CIR_LSB = 0;
localparam integer WTS_METER_T_EIR_LSB = 32;
localparam integer WTS_METER_T_CBS_LSB = 64;
localparam integer WTS_METER_T_COUPLING_LSB = 88;
localparam integer WTS_METER_T_AWARE_LSB = 89;
localparam integer WTS_METER_T_DROP_YELLOW_LSB = 90;
localparam integer WTS_METER_T_MARK_RED_EN_LSB = 91;
localparam integer WTS_METER_T_EBS_LSB = 96;
// Meter entry in TBL_DATA, state
localparam integer WTS_METER_T_C_LSB = 0;
localparam integer WTS_METER_T_E_LSB = 64;
localparam integer WTS_METER_T_MARK_RED_LSB = 127;

// Meter RAM word: configuration then state
localparam integer WTS_METER_E_CIR_LSB = 0;
localparam integer WTS_METER_E_EIR_LSB = 32;
localparam integer WTS_METER_E_CBS_LSB = 64;
localparam integer WTS_METER_E_EBS_LSB = 88;
localparam integer WTS_METER_E_COUPLING_LSB = 112;
localparam integer WTS_METER_E_AWARE_LSB = 113;
localparam integer WTS_METER_E_DROP_YELLOW_LSB = 114;
localparam integer WTS_METER_E_MARK_RED_EN_LSB = 115;
localparam integer WTS_METER_E_CONFIG_W = 116;
localparam integer WTS_METER_E_C_LSB = 116;
localparam integer WTS_METER_E_E_LSB = 150;
localparam integer WTS_METER_E_MARK_RED_LSB = 184;
localparam integer WTS_METER_E_W = 185;

// Meter operations
localparam integer WTS_METER_OP_W = 3;
localparam [2:0] WTS_METER_OP_NONE = 3'd0;
localparam [2:0] WTS_METER_OP_REFRESH = 3'd1;
localparam [2:0] WTS_METER_OP_FRAME = 3'd2;
localparam [2:0] WTS_METER_OP_READ = 3'd3;
localparam [2:0] WTS_METER_OP_WRITE_CONFIG = 3'd4;
localparam [2:0] WTS_METER_OP_WRITE_STATE = 3'd5;

// Gate context word, one per gate: admin registers, running list, change
localparam integer WTS_SGATE_C_ENABLE_LSB = 0;
localparam integer WTS_SGATE_C_ADMIN_STATE_LSB = 1;
localparam integer WTS_SGATE_C_ADMIN_LEN_LSB = 6;
localparam integer WTS_SGATE_C_ADMIN_CYCLE_LSB = 12;
localparam integer WTS_SGATE_C_ADMIN_BASE_LSB = 42;
localparam integer WTS_SGATE_C_RUNNING_LSB = 120;
localparam integer WTS_SGATE_C_OPER_LEN_LSB = 121;
localparam integer WTS_SGATE_C_OPER_CYCLE_LSB = 127;
localparam integer WTS_SGATE_C_START_LSB = 157;
localparam integer WTS_SGATE_C_INDEX_LSB = 235;
localparam integer WTS_SGATE_C_INTERVAL_LSB = 240;
localparam integer WTS_SGATE_C_KIND_LSB = 270;
localparam integer WTS_SGATE_C_PENDING_LSB = 272;
localparam integer WTS_SGATE_C_KNOWN_LSB = 273;
localparam integer WTS_SGATE_C_CHANGE_LSB = 274;
localparam integer WTS_SGATE_C_HOLD_LSB = 352;
localparam integer WTS_SGATE_C_W = 353;

// Sequencer jobs
localparam integer WTS_SGATE_JOB_W = 3;
localparam [2:0] WTS_SGATE_JOB_REFILL = 3'd0;
localparam [2:0] WTS_SGATE_JOB_REG = 3'd1;
localparam [2:0] WTS_SGATE_JOB_TABLE = 3'd2;
localparam [2:0] WTS_SGATE_JOB_COPY = 3'd3;
localparam [2:0] WTS_SGATE_JOB_STEP = 3'd4;

// Sequencer states
localparam integer WTS_SGATE_ENG_W = 3;
localparam [2:0] WTS_SGATE_ENG_IDLE = 3'd0;
localparam [2:0] WTS_SGATE_ENG_CONTEXT = 3'd1;
localparam [2:0] WTS_SGATE_ENG_ADD = 3'd2;
localparam [2:0] WTS_SGATE_ENG_ADD_MIN = 3'd3;
localparam [2:0] WTS_SGATE_ENG_DECIDE = 3'd4;
localparam [2:0] WTS_SGATE_ENG_LOAD = 3'd5;
localparam [2:0] WTS_SGATE_ENG_COPY = 3'd6;
localparam [2:0] WTS_SGATE_ENG_TABLE = 3'd7;

// List RAM split four ways by entry, so the sweep takes 1,024 cycles
localparam integer WTS_SGATE_LIST_WAYS = 4;
localparam integer WTS_SGATE_LIST_ROWS = 1024;
localparam integer WTS_SGATE_LIST_ROW_W = 10;
