// rx local definitions

// Per-stream staging sizes
localparam integer WTS_RX_HDR_DEPTH = 4;
localparam integer WTS_RX_END_DEPTH = 8;
localparam integer WTS_RX_BEAT_DEPTH = 8;
localparam integer WTS_RX_BEAT_URGENT = 4;
localparam integer WTS_RX_STAT_DEPTH = 8;

// Beats held in flops until the staging write port takes them
localparam integer WTS_RX_HOLD_DEPTH = 3;

// Staging RAM rows: beat region and header region of each stream
localparam integer WTS_RX_BEAT_SLOT_W = 3;
localparam integer WTS_RX_HDR_SLOT_W = 2;
localparam integer WTS_RX_HDR_ROW_W = WTS_RX_HDR_SLOT_W + 1;
localparam integer WTS_RX_HDR_ROWS = 2 * WTS_RX_HDR_DEPTH;
localparam integer WTS_RX_STAMP_W = WTS_TIME_W + WTS_RESID_W;
localparam integer WTS_RX_HDR_RAM_W = WTS_BEAT_DATA_W;

// Time history ring: time, residence value and addend of each cycle
localparam integer WTS_RX_RING_DEPTH = 32;
localparam integer WTS_RX_RING_W = 5;
localparam integer WTS_RX_RING_DATA_W = WTS_TIME_W + WTS_RESID_W + WTS_ADDEND_W;

// Timestamp requests outstanding per header slot
localparam integer WTS_RX_OWED_W = 2;

// Words of 8 bytes in a beat and in the header
localparam integer WTS_RX_BEAT_WORDS = 4;
localparam integer WTS_RX_HDR_WORDS = 8;

// Received byte counter, saturating above the largest frame limit
localparam integer WTS_RX_COUNT_W = 12;

// Reflected CRC-32 and the register value left by a good frame with its FCS
localparam [31:0] WTS_RX_CRC_INIT = 32'hFFFF_FFFF;
localparam [31:0] WTS_RX_CRC_POLY = 32'hEDB8_8320;
localparam [31:0] WTS_RX_CRC_RESIDUE = 32'hDEBB_20E3;

// Stream-local statistics record, port and pmac added at the output
localparam integer WTS_RX_SREC_LEN_LSB = 0;
localparam integer WTS_RX_SREC_GOOD = 11;
localparam integer WTS_RX_SREC_FCS = 12;
localparam integer WTS_RX_SREC_RUNT = 13;
localparam integer WTS_RX_SREC_OVERSIZE = 14;
localparam integer WTS_RX_SREC_MACERR = 15;
localparam integer WTS_RX_SREC_OVERFLOW = 16;
localparam integer WTS_RX_SREC_DOWN = 17;
localparam integer WTS_RX_SREC_W = 18;

// End flags as held per frame: fcs, oversize, macerr, overflow
localparam integer WTS_RX_FLAG_FCS = 0;
localparam integer WTS_RX_FLAG_OVERSIZE = 1;
localparam integer WTS_RX_FLAG_MACERR = 2;
localparam integer WTS_RX_FLAG_OVERFLOW = 3;
localparam integer WTS_RX_FLAG_W = 4;

// Timestamp pipeline: multiply two stages, then wts_ptp_time_add
localparam integer WTS_RX_STAMP_LATENCY = 6;
