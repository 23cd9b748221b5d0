// Egress unit definitions

// Header offsets and tag values
localparam integer WTS_TX_TAG_OFFSET = 12;
localparam integer WTS_TX_TAG_BYTES = 4;
localparam integer WTS_TX_RTAG_BYTES = 6;
localparam [15:0] WTS_TX_TPID_CTAG = 16'h8100;
localparam [15:0] WTS_TX_TPID_STAG = 16'h88A8;

// Edit deltas and byte offsets
localparam integer WTS_TX_DELTA_W = 6;
localparam integer WTS_TX_SHIFT_W = 5;
localparam integer WTS_TX_EDGE_W = 7;
localparam integer WTS_TX_INDEX_W = 2;
localparam [5:0] WTS_TX_DELTA_TAG_ADD = 6'd4;
localparam [5:0] WTS_TX_DELTA_TAG_REMOVE = 6'd60;
localparam [5:0] WTS_TX_DELTA_RTAG_ADD = 6'd6;
localparam [5:0] WTS_TX_DELTA_RTAG_REMOVE = 6'd58;

// Output entry: one beat of the edited frame, with the flag of a first entry
// whose tag gets the port's TPID in the gearbox
localparam integer WTS_TXQ_DATA_LSB = 0;
localparam integer WTS_TXQ_BYTES_LSB = 256;
localparam integer WTS_TXQ_FIRST_LSB = 262;
localparam integer WTS_TXQ_LAST_LSB = 263;
localparam integer WTS_TXQ_ERR_LSB = 264;
localparam integer WTS_TXQ_CREDITS_LSB = 265;
localparam integer WTS_TXQ_CREDITS_W = 2;
localparam integer WTS_TXQ_EVENT_LSB = 267;
localparam integer WTS_TXQ_TAG_LSB = 268;
localparam integer WTS_TXQ_W = 269;

// Output queue sizing and the start rule, in output beats. The beat store
// holds 12 entries per stream, and a stream stages its next 2 in flops.
localparam integer WTS_TX_FIFO_DEPTH = 12;
localparam integer WTS_TX_STAGE_DEPTH = 2;
localparam integer WTS_TX_STAGE_COUNT_W = 2;
// Beat store address, wide enough for the full build
localparam integer WTS_TX_ENTRY_W = 9;
// Ports served by one read port of a store bank. Each bank keeps one copy of
// its entries per read port, so the streams of 4 ports share one read a cycle.
localparam integer WTS_TX_PORTS_PER_READ = 4;
// Read urgency of a stream: 3 sending with at most 2 staged words left, 2
// sending with more, 1 a frame waiting for its second entry, 0 otherwise
localparam integer WTS_TX_URGENCY_W = 2;
localparam integer WTS_TX_URGENCY_LEVELS = 4;
localparam integer WTS_TX_FIFO_PTR_W = 4;
localparam integer WTS_TX_FIFO_COUNT_W = 4;
localparam integer WTS_TX_START_BEATS = 4;
// Below 10 Gb/s a cut-through copy starts with the output beats of its speed
// in the queue, or with 3 that have stood for the wait of its speed, both
// indexed by the speed code. The MAC may take the first 9 words at once, the
// gearbox must present each word as soon as the one before is taken, and the
// last beat comes about 14 cycles behind the ingress because it waits for the
// end record. Either rule keeps 22 cycles of the MAC's line rate banked ahead
// of the word before the last beat, which leaves 8 for a late beat. The wait
// is 22 cycles plus one word time. The 10 Gb/s entries are not used.
localparam integer WTS_TX_CT_WAIT_BEATS = 3;
localparam [4*WTS_TX_FIFO_COUNT_W-1:0] WTS_TX_CT_BEATS =
    (5 << (2 * WTS_TX_FIFO_COUNT_W)) | (4 << WTS_TX_FIFO_COUNT_W) | 4;
localparam integer WTS_TX_CT_WAIT_W = 6;
localparam [4*WTS_TX_CT_WAIT_W-1:0] WTS_TX_CT_WAITS =
    (27 << (2 * WTS_TX_CT_WAIT_W)) | (32 << WTS_TX_CT_WAIT_W) | 47;
localparam integer WTS_TX_CREDIT_COUNT_W = 4;

// Padding of short frames, which always falls in the second beat
localparam integer WTS_TX_MIN_LEN = 60;
localparam integer WTS_TX_PAD_LAST_BYTES = WTS_TX_MIN_LEN - WTS_BEAT_BYTES;

// Gearbox
localparam integer WTS_TX_WORDS_PER_BEAT = 4;
localparam integer WTS_TX_WORD_INDEX_W = 2;
localparam integer WTS_TX_WORD_COUNT_W = 4;
localparam [1:0] WTS_TXG_IDLE = 2'd0;
localparam [1:0] WTS_TXG_SEND = 2'd1;
localparam [1:0] WTS_TXG_DRAIN = 2'd2;

// Word that ends a frame early: one zero byte with the error marker
localparam [7:0] WTS_TX_END_KEEP = 8'h01;
localparam [3:0] WTS_TX_END_COUNT = 4'd1;

// Transmit statistics queue per stream: {discard, err, len}
localparam integer WTS_TX_STATQ_DEPTH = 4;
localparam integer WTS_TX_STATQ_W = WTS_LEN_W + 2;
// Copies discarded by a port reset and not yet reported, per stream
localparam integer WTS_TX_DISCARD_COUNT_W = 5;

// Timestamp record of a PTP event frame, written once into the record store
// for all the streams that take the frame: the ingress residence value, the
// position of the correction field and the fields of the two-step report
localparam integer WTS_TXR_RESID_LSB = 0;
localparam integer WTS_TXR_POS_LSB = 64;
localparam integer WTS_TXR_REPORT_LSB = 70;
localparam integer WTS_TXR_W = 178;
localparam integer WTS_TXR_TS_LSB = 0;
localparam integer WTS_TXR_MSGTYPE_LSB = 80;
localparam integer WTS_TXR_DOMAIN_LSB = 84;
localparam integer WTS_TXR_SEQ_LSB = 92;
localparam integer WTS_TXR_REPORT_W = 108;
localparam integer WTS_TX_POS_W = 6;
localparam integer WTS_TX_CORR_W = 64;
localparam integer WTS_TX_CORR_BYTES = 8;

// Record pointers per stream: a record waits from the first beat of its
// frame, and 8 credits hold at most 4 frames that have not started. The
// store holds one more record per stream, that of a started two-step frame
// whose strobe has not yet been taken.
localparam integer WTS_TX_TSQ_DEPTH = 4;
localparam integer WTS_TX_TSQ_COUNT_W = 3;
localparam integer WTS_TX_TSQ_PTR_W = 2;
localparam integer WTS_TX_REC_PER_STREAM = 5;
localparam integer WTS_TX_REC_ENTRY_W = 7;

// Conversion of a loaded record into the one-step constant part
localparam [1:0] WTS_TXK_IDLE = 2'd0;
localparam [1:0] WTS_TXK_LOW = 2'd1;
localparam [1:0] WTS_TXK_HIGH = 2'd2;
localparam [1:0] WTS_TXK_READY = 2'd3;

// Cycles the correction pipeline needs after its constants change
localparam integer WTS_TX_PRIME_CYCLES = 4;
localparam integer WTS_TX_PRIME_W = 3;

// Frame word counter of the gearbox, saturating
localparam integer WTS_TX_FRAME_WORD_W = 4;

// Strobe capture handed to the two-step FIFO: the number of the strobe cycle
// in the time history, the sub-cycle offset and the record of the frame
localparam integer WTS_TXC_CYCLE_LSB = 0;
localparam integer WTS_TXC_OFFSET_LSB = 5;
localparam integer WTS_TXC_RECORD_LSB = 13;
localparam integer WTS_TXC_W = 20;

// History of the distributed time and addend, one entry per cycle
localparam integer WTS_TX_STAMP_HISTORY = 32;
localparam integer WTS_TX_STAMP_CYCLE_W = 5;

// Two-step FIFO entry
localparam integer WTS_TSF_REPORT_LSB = 0;
localparam integer WTS_TSF_STREAM_LSB = 108;
localparam integer WTS_TSF_EGRESS_LSB = 113;
localparam integer WTS_TSF_W = 225;
localparam integer WTS_TX_TS_DEPTH = 16;
localparam integer WTS_TX_TS_COUNT_W = 5;

// Egress timestamp pipeline: two multiply stages, then wts_ptp_time_add
localparam integer WTS_TX_STAMP_LATENCY = 6;

// Register window
localparam [11:0] WTS_TX_REG_TS_STATUS = 12'h000;
localparam [11:0] WTS_TX_REG_TS_DATA0 = 12'h010;
localparam [11:0] WTS_TX_REG_TS_DATA1 = 12'h014;
localparam [11:0] WTS_TX_REG_TS_DATA2 = 12'h018;
localparam [11:0] WTS_TX_REG_TS_DATA3 = 12'h01C;
localparam [11:0] WTS_TX_REG_TS_DATA4 = 12'h020;
localparam [11:0] WTS_TX_REG_TS_DATA5 = 12'h024;
localparam [11:0] WTS_TX_REG_TS_DATA6 = 12'h028;
localparam [11:0] WTS_TX_REG_TS_DATA7 = 12'h02C;
localparam integer WTS_TX_TS_OVERFLOW_BIT = 8;
