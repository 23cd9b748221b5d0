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
