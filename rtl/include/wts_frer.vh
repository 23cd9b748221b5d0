// Replication and elimination definitions

localparam integer WTS_NUM_GENERATORS = 1024;
localparam integer WTS_NUM_RECOVERY = 256;
localparam integer WTS_RECOVERY_W = 8;

// Generation entry as stored
localparam integer WTS_GEN_E_GEN_EN_LSB = 0;
localparam integer WTS_GEN_E_RCV_EN_LSB = 1;
localparam integer WTS_GEN_E_RCV_INDEX_LSB = 2;
localparam integer WTS_GEN_E_SPLIT_LSB = 10;
localparam integer WTS_GEN_E_STRIP_LSB = 22;
localparam integer WTS_GEN_E_SEQ_LSB = 34;
localparam integer WTS_GEN_E_W = 50;

// Generation entry in TBL_DATA0..3
localparam integer WTS_GEN_T_GEN_EN_LSB = 0;
localparam integer WTS_GEN_T_RCV_EN_LSB = 1;
localparam integer WTS_GEN_T_RCV_INDEX_LSB = 8;
localparam integer WTS_GEN_T_SEQ_LSB = 16;
localparam integer WTS_GEN_T_SPLIT_LSB = 32;
localparam integer WTS_GEN_T_STRIP_LSB = 48;

// Recovery geometry
localparam integer WTS_RCV_HIST_MAX = 32;
localparam integer WTS_RCV_HIST_LEN_W = 6;
localparam integer WTS_RCV_PATHS_W = 4;
localparam integer WTS_RCV_PERIOD_W = 20;
localparam integer WTS_RCV_RESET_PERIOD_W = 12;
// Latent error reset period unit, 256 us
localparam integer WTS_RCV_RESET_UNIT_W = 8;
localparam integer WTS_RCV_LIMIT_W = 12;
localparam integer WTS_RCV_TIME_W = 24;
localparam integer WTS_RCV_DIFF_W = 16;
localparam integer WTS_RCV_LOST_W = 6;
// Cycles per microsecond tick at 384 MHz nominal
localparam integer WTS_RCV_TICK_CYCLES = 384;
localparam integer WTS_RCV_TICK_W = 9;

// Handle to recovery function map, a copy of two generation fields
localparam integer WTS_RCV_MAP_EN_LSB = 0;
localparam integer WTS_RCV_MAP_INDEX_LSB = 1;
localparam integer WTS_RCV_MAP_W = 1 + WTS_RECOVERY_W;

// Recovery entry as stored: configuration, then state
localparam integer WTS_RCV_E_EN_LSB = 0;
localparam integer WTS_RCV_E_MATCH_LSB = 1;
localparam integer WTS_RCV_E_TAKE_NO_SEQ_LSB = 2;
localparam integer WTS_RCV_E_LATENT_EN_LSB = 3;
localparam integer WTS_RCV_E_PATHS_LSB = 4;
localparam integer WTS_RCV_E_HIST_LEN_LSB = 8;
localparam integer WTS_RCV_E_TIMEOUT_LSB = 14;
localparam integer WTS_RCV_E_LIMIT_LSB = 34;
localparam integer WTS_RCV_E_TEST_PERIOD_LSB = 46;
localparam integer WTS_RCV_E_RESET_PERIOD_LSB = 66;
localparam integer WTS_RCV_E_CONFIG_W = 78;
localparam integer WTS_RCV_E_SEQ_LSB = 78;
localparam integer WTS_RCV_E_HISTORY_LSB = 94;
localparam integer WTS_RCV_E_TAKE_ANY_LSB = 126;
localparam integer WTS_RCV_E_PASS_TIME_LSB = 127;
localparam integer WTS_RCV_E_TEST_TIME_LSB = 151;
localparam integer WTS_RCV_E_RESET_TIME_LSB = 175;
localparam integer WTS_RCV_E_DIFF_LSB = 199;
localparam integer WTS_RCV_E_W = 215;

// Recovery entry in TBL_DATA0..3
localparam integer WTS_RCV_T_EN_LSB = 0;
localparam integer WTS_RCV_T_MATCH_LSB = 1;
localparam integer WTS_RCV_T_TAKE_NO_SEQ_LSB = 2;
localparam integer WTS_RCV_T_LATENT_EN_LSB = 3;
localparam integer WTS_RCV_T_PATHS_LSB = 4;
localparam integer WTS_RCV_T_HIST_LEN_LSB = 8;
localparam integer WTS_RCV_T_TAKE_ANY_LSB = 15;
localparam integer WTS_RCV_T_SEQ_LSB = 16;
localparam integer WTS_RCV_T_TIMEOUT_LSB = 32;
localparam integer WTS_RCV_T_LIMIT_LSB = 52;
localparam integer WTS_RCV_T_TEST_PERIOD_LSB = 64;
localparam integer WTS_RCV_T_RESET_PERIOD_LSB = 84;
localparam integer WTS_RCV_T_HISTORY_LSB = 96;

// Recovery event record towards the statistics merge
localparam integer WTS_RCV_EV_INDEX_LSB = 0;
localparam integer WTS_RCV_EV_RESET_LSB = 8;
localparam integer WTS_RCV_EV_KIND_LSB = 9;
localparam integer WTS_RCV_EV_OOO_LSB = 13;
localparam integer WTS_RCV_EV_LOST_LSB = 14;
localparam integer WTS_RCV_EV_LATENT_LSB = 20;
localparam integer WTS_RCV_EV_LATENT_RESET_LSB = 21;
localparam integer WTS_RCV_EV_W = 22;
