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
