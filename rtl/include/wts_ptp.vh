// Time base local definitions

// Register offsets in the ptp window
localparam [11:0] WTS_PTP_REG_CTRL = 12'h000;
localparam [11:0] WTS_PTP_REG_STATUS = 12'h004;
localparam [11:0] WTS_PTP_REG_ADDEND_LO = 12'h010;
localparam [11:0] WTS_PTP_REG_ADDEND_HI = 12'h014;
localparam [11:0] WTS_PTP_REG_TIME_SEC_LO = 12'h020;
localparam [11:0] WTS_PTP_REG_TIME_SEC_HI = 12'h024;
localparam [11:0] WTS_PTP_REG_TIME_NS = 12'h028;
localparam [11:0] WTS_PTP_REG_TIME_FRAC = 12'h02C;
localparam [11:0] WTS_PTP_REG_RESID_NS = 12'h030;
localparam [11:0] WTS_PTP_REG_RESID_FRAC = 12'h034;
localparam [11:0] WTS_PTP_REG_STEP_SEC_LO = 12'h040;
localparam [11:0] WTS_PTP_REG_STEP_SEC_HI = 12'h044;
localparam [11:0] WTS_PTP_REG_STEP_NS = 12'h048;
localparam [11:0] WTS_PTP_REG_STEP_FRAC = 12'h04C;
localparam [11:0] WTS_PTP_REG_STEP_CMD = 12'h050;
localparam [11:0] WTS_PTP_REG_SLEW_AMOUNT = 12'h060;
localparam [11:0] WTS_PTP_REG_SLEW_COUNT = 12'h064;
localparam [11:0] WTS_PTP_REG_CAP0_SEC_LO = 12'h080;
localparam [11:0] WTS_PTP_REG_CAP0_SEC_HI = 12'h084;
localparam [11:0] WTS_PTP_REG_CAP0_NS = 12'h088;
localparam [11:0] WTS_PTP_REG_CAP0_FRAC = 12'h08C;
localparam [11:0] WTS_PTP_REG_CAP1_SEC_LO = 12'h090;
localparam [11:0] WTS_PTP_REG_CAP1_SEC_HI = 12'h094;
localparam [11:0] WTS_PTP_REG_CAP1_NS = 12'h098;
localparam [11:0] WTS_PTP_REG_CAP1_FRAC = 12'h09C;
localparam [11:0] WTS_PTP_REG_PPS_START_SEC_LO = 12'h0A0;
localparam [11:0] WTS_PTP_REG_PPS_START_SEC_HI = 12'h0A4;
localparam [11:0] WTS_PTP_REG_PPS_START_NS = 12'h0A8;
localparam [11:0] WTS_PTP_REG_PPS_PERIOD = 12'h0AC;
localparam [11:0] WTS_PTP_REG_PPS_WIDTH = 12'h0B0;

// CTRL fields
localparam integer WTS_PTP_CTRL_CAP0_EN = 0;
localparam integer WTS_PTP_CTRL_CAP1_EN = 1;
localparam integer WTS_PTP_CTRL_PPS_EN = 2;
localparam integer WTS_PTP_CTRL_PPS_WAVE = 3;

// STATUS fields, write one to clear
localparam integer WTS_PTP_STATUS_CAP0_VALID = 0;
localparam integer WTS_PTP_STATUS_CAP1_VALID = 1;

// STEP_CMD values
localparam [1:0] WTS_PTP_STEP_SET = 2'd1;
localparam [1:0] WTS_PTP_STEP_ADD = 2'd2;

// Writable addend bits; the increment must stay below 16 ns
localparam integer WTS_PTP_ADDEND_HI_W = 4;

// Increments below 16 ns let the wrap be decided from a window flag
localparam [31:0] WTS_PTP_NS_WRAP_WINDOW = 32'd999_999_984;

// Cycles from a step command write to the lead counter load
localparam integer WTS_PTP_STEP_DELAY = 4;

// Pipeline depth of wts_ptp_time_add
localparam integer WTS_PTP_TIME_ADD_LATENCY = 4;

// Periodic output: edges are decided from the lead time and delayed to the
// distributed time, and two cycles pass after an edge before the next
localparam integer WTS_PPS_EDGE_DELAY = 6;
localparam [1:0] WTS_PPS_HOLDOFF = 2'd2;
