// Winterthur-TSN register map
//
// Byte addresses on the 20-bit AXI4-Lite address. Every register is 32 bits
// wide and word aligned.

localparam integer WTS_AXI_ADDR_W = 20;
localparam integer WTS_AXI_DATA_W = 32;

// Address windows
localparam [19:0] WTS_WIN_GLOBAL = 20'h00000;
localparam [19:0] WTS_WIN_TABLE = 20'h01000;
localparam [19:0] WTS_WIN_PTP = 20'h02000;
localparam [19:0] WTS_WIN_TX = 20'h03000;
localparam [19:0] WTS_WIN_PORT = 20'h04000;
localparam [19:0] WTS_WIN_CLASS = 20'h08000;
localparam [19:0] WTS_WIN_TAS = 20'h10000;
localparam [19:0] WTS_WIN_PSFP = 20'h20000;
localparam [19:0] WTS_WIN_FRER = 20'h30000;
localparam [19:0] WTS_WIN_STAT_PORT = 20'h40000;
localparam [19:0] WTS_WIN_STAT_FILTER = 20'h60000;
localparam [19:0] WTS_WIN_STAT_FRER = 20'h70000;
localparam [19:0] WTS_WIN_STAT_GEN = 20'h78000;
localparam integer WTS_WIN_SMALL_SIZE = 32'h01000;
localparam integer WTS_WIN_UNIT_SIZE = 32'h10000;
localparam integer WTS_PORT_STRIDE = 32'h100;
localparam integer WTS_CLASS_STRIDE = 32'h10;
localparam integer WTS_TAS_PORT_STRIDE = 32'h1000;
localparam integer WTS_STAT_PORT_STRIDE = 32'h400;
localparam integer WTS_STAT_FILTER_STRIDE = 32'h40;
localparam integer WTS_STAT_FRER_STRIDE = 32'h80;
localparam integer WTS_STAT_GEN_STRIDE = 32'h8;

// Register-bus unit selects
localparam integer WTS_REG_UNITS = 5;
localparam integer WTS_REG_SEL_PTP = 0;
localparam integer WTS_REG_SEL_TX = 1;
localparam integer WTS_REG_SEL_TAS = 2;
localparam integer WTS_REG_SEL_PSFP = 3;
localparam integer WTS_REG_SEL_FRER = 4;

// Global registers
localparam [11:0] WTS_REG_ID = 12'h000;
localparam [11:0] WTS_REG_VERSION = 12'h004;
localparam [11:0] WTS_REG_CAPABILITY = 12'h008;
localparam [11:0] WTS_REG_STATUS = 12'h00C;
localparam [11:0] WTS_REG_CTRL = 12'h010;
localparam [11:0] WTS_REG_AGING_TIME = 12'h014;
localparam [11:0] WTS_REG_RTAG_ETYPE = 12'h018;
localparam [11:0] WTS_REG_SCHED_CELL_RESERVE = 12'h01C;
localparam [11:0] WTS_REG_SCHED_DESC_RESERVE = 12'h020;
localparam [11:0] WTS_REG_PORT_RESET = 12'h030;
localparam [11:0] WTS_REG_PORT_RESET_STATUS = 12'h034;
localparam [11:0] WTS_REG_IRQ_STATUS = 12'h040;
localparam [11:0] WTS_REG_IRQ_ENABLE = 12'h044;
localparam [11:0] WTS_REG_SCRATCH = 12'h060;

localparam [31:0] WTS_ID_VALUE = 32'h5754_534E;
localparam [31:0] WTS_VERSION_VALUE = 32'h0001_0000;

// STATUS fields
localparam integer WTS_STATUS_INIT_DONE = 0;
localparam integer WTS_STATUS_FDB_INIT = 1;
localparam integer WTS_STATUS_PRS_INIT = 2;
localparam integer WTS_STATUS_PSFP_INIT = 3;
localparam integer WTS_STATUS_FRER_INIT = 4;
localparam integer WTS_STATUS_BM_INIT = 5;
localparam integer WTS_STATUS_QM_INIT = 6;
localparam integer WTS_STATUS_TAS_INIT = 7;
localparam integer WTS_STATUS_CSR_INIT = 8;

// CTRL fields
localparam integer WTS_CTRL_LEARN_EN = 0;
localparam integer WTS_CTRL_AGING_EN = 1;

// Interrupt bits
localparam integer WTS_IRQ_TABLE_DONE = 0;
localparam integer WTS_IRQ_PTP_CAPTURE0 = 1;
localparam integer WTS_IRQ_PTP_CAPTURE1 = 2;
localparam integer WTS_IRQ_PTP_PPS = 3;
localparam integer WTS_IRQ_TAS_CHANGE = 4;
localparam integer WTS_IRQ_TAS_ERROR = 5;
localparam integer WTS_IRQ_PSFP_BLOCKED = 6;
localparam integer WTS_IRQ_FRER_LATENT = 7;
localparam integer WTS_IRQ_TWO_STEP = 8;
localparam integer WTS_IRQ_LEARN_FAIL = 9;
localparam integer WTS_IRQ_PORT_RESET_DONE = 10;
localparam integer WTS_NUM_IRQ = 11;

// Table access engine
localparam [11:0] WTS_REG_TBL_CMD = 12'h000;
localparam [11:0] WTS_REG_TBL_INDEX = 12'h004;
localparam [11:0] WTS_REG_TBL_STATUS = 12'h008;
localparam [11:0] WTS_REG_TBL_DATA0 = 12'h010;
localparam [11:0] WTS_REG_TBL_DATA1 = 12'h014;
localparam [11:0] WTS_REG_TBL_DATA2 = 12'h018;
localparam [11:0] WTS_REG_TBL_DATA3 = 12'h01C;
localparam integer WTS_TBL_ID_W = 4;
localparam integer WTS_TBL_OP_W = 4;
localparam integer WTS_TBL_INDEX_W = 16;
localparam integer WTS_TBL_DATA_W = 128;
localparam integer WTS_TBL_STATUS_W = 4;
localparam [3:0] WTS_TBL_MAC = 4'd0;
localparam [3:0] WTS_TBL_VLAN = 4'd1;
localparam [3:0] WTS_TBL_SID = 4'd2;
localparam [3:0] WTS_TBL_FILTER = 4'd3;
localparam [3:0] WTS_TBL_GEN = 4'd4;
localparam [3:0] WTS_TBL_GATE_LIST = 4'd5;
localparam [3:0] WTS_TBL_SGATE_LIST = 4'd6;
localparam [3:0] WTS_TBL_METER = 4'd7;
localparam [3:0] WTS_TBL_RECOVERY = 4'd8;
localparam [3:0] WTS_TBL_OP_READ = 4'd0;
localparam [3:0] WTS_TBL_OP_WRITE = 4'd1;
localparam [3:0] WTS_TBL_OP_INSERT = 4'd2;
localparam [3:0] WTS_TBL_OP_DELETE = 4'd3;
localparam [3:0] WTS_TBL_OP_FLUSH = 4'd4;
localparam [3:0] WTS_TBL_OP_LOOKUP = 4'd5;
localparam [3:0] WTS_TBL_OK = 4'd0;
localparam [3:0] WTS_TBL_NOT_FOUND = 4'd1;
localparam [3:0] WTS_TBL_FULL = 4'd2;
localparam [3:0] WTS_TBL_BAD_INDEX = 4'd3;
localparam [3:0] WTS_TBL_BAD_OP = 4'd4;
localparam [3:0] WTS_TBL_BAD_TABLE = 4'd5;
localparam [3:0] WTS_TBL_STATIC = 4'd6;

// Per-port registers at WTS_WIN_PORT + port * WTS_PORT_STRIDE
localparam [7:0] WTS_REG_PORT_CTRL = 8'h00;
localparam [7:0] WTS_REG_PORT_VLAN = 8'h04;
localparam [7:0] WTS_REG_PORT_MAX_LEN = 8'h08;
localparam [7:0] WTS_REG_PORT_PCP_MAP = 8'h0C;
localparam [7:0] WTS_REG_PORT_TX_LATENCY = 8'h10;
localparam [7:0] WTS_REG_PORT_RX_LATENCY = 8'h14;
localparam [7:0] WTS_REG_PORT_SCHED_TC = 8'h18;
localparam [7:0] WTS_REG_PORT_CELL_LIMIT = 8'h1C;
localparam [7:0] WTS_REG_PORT_DESC_LIMIT = 8'h20;
localparam [7:0] WTS_REG_PORT_PREEMPT = 8'h24;
localparam [7:0] WTS_REG_PORT_HOLD_ADVANCE = 8'h28;
localparam [7:0] WTS_REG_PORT_RELEASE_ADVANCE = 8'h2C;
localparam [7:0] WTS_REG_PORT_STATUS = 8'h30;

// PORT_CTRL fields
localparam integer WTS_PORT_CTRL_RX_EN = 0;
localparam integer WTS_PORT_CTRL_TX_EN = 1;
localparam integer WTS_PORT_CTRL_CUT_THROUGH = 2;
localparam integer WTS_PORT_CTRL_PREEMPT_EN = 3;
localparam integer WTS_PORT_CTRL_ONE_STEP = 4;
localparam integer WTS_PORT_CTRL_STAG = 5;
localparam integer WTS_PORT_CTRL_LEARN_EN = 6;
localparam integer WTS_PORT_CTRL_INGRESS_FILTER = 7;
localparam integer WTS_PORT_CTRL_SPEED_LSB = 8;

// PORT_STATUS fields
localparam integer WTS_PORT_STATUS_IN_RESET = 0;
localparam integer WTS_PORT_STATUS_PREEMPT_ACTIVE = 1;
localparam integer WTS_PORT_STATUS_VERIFY_LSB = 2;

// Per-class registers at WTS_WIN_CLASS + port * WTS_PORT_STRIDE + tc * WTS_CLASS_STRIDE
localparam [3:0] WTS_REG_CLASS_MAX_SDU = 4'h0;
localparam [3:0] WTS_REG_CLASS_CELL_LIMIT = 4'h4;
localparam [3:0] WTS_REG_CLASS_DESC_LIMIT = 4'h8;
localparam [3:0] WTS_REG_CLASS_IDLE_SLOPE = 4'hC;

// Per-port statistics, 64-bit counters at WTS_WIN_STAT_PORT + port * WTS_STAT_PORT_STRIDE
localparam [9:0] WTS_STAT_RX_FRAMES = 10'h000;
localparam [9:0] WTS_STAT_RX_OCTETS = 10'h008;
localparam [9:0] WTS_STAT_RX_FCS_ERRORS = 10'h010;
localparam [9:0] WTS_STAT_RX_RUNTS = 10'h018;
localparam [9:0] WTS_STAT_RX_OVERSIZE = 10'h020;
localparam [9:0] WTS_STAT_RX_MAC_ERRORS = 10'h028;
localparam [9:0] WTS_STAT_RX_OVERFLOW = 10'h030;
localparam [9:0] WTS_STAT_TX_FRAMES = 10'h038;
localparam [9:0] WTS_STAT_TX_OCTETS = 10'h040;
localparam [9:0] WTS_STAT_TX_ERRORS = 10'h048;
localparam [9:0] WTS_STAT_TX_DISCARDS = 10'h050;
localparam [9:0] WTS_STAT_DROP_BASE = 10'h080;
localparam [9:0] WTS_STAT_QUEUE_DROP_BASE = 10'h200;
localparam [9:0] WTS_STAT_TX_OVERRUN_BASE = 10'h240;

// Per-filter statistics at WTS_WIN_STAT_FILTER + filter * WTS_STAT_FILTER_STRIDE
localparam [5:0] WTS_STAT_FILTER_MATCHING = 6'h00;
localparam [5:0] WTS_STAT_FILTER_PASSING = 6'h08;
localparam [5:0] WTS_STAT_FILTER_GATE_DROP = 6'h10;
localparam [5:0] WTS_STAT_FILTER_SDU_DROP = 6'h18;
localparam [5:0] WTS_STAT_FILTER_METER_DROP = 6'h20;

// Reset values
localparam [15:0] WTS_RTAG_ETYPE_DEFAULT = 16'hF1C1;
localparam [23:0] WTS_PCP_MAP_DEFAULT = 24'hFAC688;
localparam [31:0] WTS_AGING_TIME_DEFAULT = 32'd300000;
localparam [11:0] WTS_PVID_DEFAULT = 12'd1;
