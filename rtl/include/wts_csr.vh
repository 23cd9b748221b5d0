// Winterthur-TSN csr local definitions

// Global registers added beside the fixed map
localparam [11:0] WTS_REG_BUF_FREE = 12'h050;
localparam [11:0] WTS_REG_BUF_USED = 12'h054;
localparam [11:0] WTS_REG_BUF_INFLIGHT = 12'h058;
localparam [11:0] WTS_REG_LEARN_FAIL_LO = 12'h070;
localparam [11:0] WTS_REG_LEARN_FAIL_HI = 12'h074;

// CAPABILITY fields
localparam integer WTS_CAP_PORTS_LSB = 0;
localparam integer WTS_CAP_FAST_BASE_LSB = 8;
localparam integer WTS_CAP_CELLS_LSB = 16;

// PORT_VLAN fields
localparam integer WTS_PORT_VLAN_PVID_LSB = 0;
localparam integer WTS_PORT_VLAN_PCP_LSB = 13;

// TBL_CMD and TBL_STATUS fields
localparam integer WTS_TBL_CMD_ID_LSB = 0;
localparam integer WTS_TBL_CMD_OP_LSB = 4;
localparam integer WTS_TBL_STATUS_BUSY = 0;
localparam integer WTS_TBL_STATUS_OVERRUN = 1;
localparam integer WTS_TBL_STATUS_CODE_LSB = 4;

// Statistics sizes
localparam integer WTS_STAT_FILTERS = 1024;
localparam integer WTS_STAT_FRER_INDICES = 256;
localparam integer WTS_STAT_FRER_KINDS = 10;
localparam integer WTS_STAT_REASON_SLOTS = 32;

// AXI4-Lite responses
localparam [1:0] WTS_AXI_OKAY = 2'b00;
localparam [1:0] WTS_AXI_SLVERR = 2'b10;

// Access targets inside the csr
localparam integer WTS_CSR_TARGETS = 5;
localparam integer WTS_CSR_TARGET_REGS = 0;
localparam integer WTS_CSR_TARGET_TABLE = 1;
localparam integer WTS_CSR_TARGET_BUS = 2;
localparam integer WTS_CSR_TARGET_STAT = 3;
localparam integer WTS_CSR_TARGET_NONE = 4;

// Counter engines
localparam integer WTS_CNT_STORE_PENDING = 0;
localparam integer WTS_CNT_STORE_FIFO = 1;
localparam integer WTS_CNT_FIFO_DEPTH = 8;
localparam integer WTS_CNT_FIFO_DEEP = 16;
localparam integer WTS_CNT_READ_SHARED = 0;
localparam integer WTS_CNT_READ_COPY = 1;
localparam integer WTS_CNT_MERGE_W = 5;
localparam integer WTS_CNT_PEND_SPAN = 3;
localparam integer WTS_CNT_PEND_EXTRA = 8;
localparam integer WTS_CNT_W = 64;
localparam integer WTS_CNT_HALF_W = 32;
localparam integer WTS_CNT_ADDR_W = 10;
localparam integer WTS_CNT_LANES = 31;
localparam integer WTS_LANE_RX_FRAMES = 0;
localparam integer WTS_LANE_RX_OCTETS = 1;
localparam integer WTS_LANE_RX_FCS = 2;
localparam integer WTS_LANE_RX_RUNTS = 3;
localparam integer WTS_LANE_RX_OVERSIZE = 4;
localparam integer WTS_LANE_RX_MACERR = 5;
localparam integer WTS_LANE_RX_OVERFLOW = 6;
localparam integer WTS_LANE_TX_FRAMES = 7;
localparam integer WTS_LANE_TX_OCTETS = 8;
localparam integer WTS_LANE_TX_ERRORS = 9;
localparam integer WTS_LANE_DROP = 10;
localparam integer WTS_LANE_MATCHING = 11;
localparam integer WTS_LANE_PASSING = 12;
localparam integer WTS_LANE_GATE_DROP = 13;
localparam integer WTS_LANE_SDU_DROP = 14;
localparam integer WTS_LANE_METER_DROP = 15;
// One FRER lane per counter kind, generated frames first
localparam integer WTS_LANE_FRER = 16;
localparam integer WTS_LANE_LEARN = 26;
localparam integer WTS_LANE_QUEUE_DROP = 27;
localparam integer WTS_LANE_TX_DISCARDS = 28;
localparam integer WTS_LANE_PORT_DOWN = 29;
localparam integer WTS_LANE_TX_OVERRUN = 30;
localparam integer WTS_LANE_ID_W = 5;

// Statistics windows for the high-word snapshot
localparam integer WTS_SNAP_WINDOWS = 4;
localparam integer WTS_SNAP_GLOBAL = 0;
localparam integer WTS_SNAP_PORT = 1;
localparam integer WTS_SNAP_FILTER = 2;
localparam integer WTS_SNAP_FRER = 3;
localparam integer WTS_SNAP_ID_W = 2;

// Table owners
localparam integer WTS_TBL_OWNERS = 5;
localparam integer WTS_TBL_OWNER_FDB = 0;
localparam integer WTS_TBL_OWNER_PRS = 1;
localparam integer WTS_TBL_OWNER_PSFP = 2;
localparam integer WTS_TBL_OWNER_FRER = 3;
localparam integer WTS_TBL_OWNER_TAS = 4;
