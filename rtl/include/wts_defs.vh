// Winterthur-TSN shared definitions
//
// Included inside module bodies, so there is no include guard. Records are
// packed vectors; a field is read as rec[X_LSB +: X_W].

// Build limits
localparam integer WTS_MAX_PORTS = 12;
localparam integer WTS_PORT_W = 4;
localparam integer WTS_MAX_STREAMS = 2 * WTS_MAX_PORTS;
localparam integer WTS_STREAM_W = 5;
localparam integer WTS_NUM_TC = 8;
localparam integer WTS_TC_W = 3;
localparam integer WTS_PCP_W = 3;
localparam integer WTS_QUEUE_W = 7;
localparam integer WTS_MAX_CELLS = 8192;
localparam integer WTS_CELL_W = 13;
localparam integer WTS_DESC_W_IDX = 13;
localparam integer WTS_CELL_BYTES = 128;
localparam integer WTS_BEAT_BYTES = 32;
localparam integer WTS_BEATS_PER_CELL = 4;
localparam integer WTS_BEAT_DATA_W = 256;
localparam integer WTS_BEAT_BYTES_W = 6;
localparam integer WTS_WORD_DATA_W = 64;
localparam integer WTS_WORD_KEEP_W = 8;
localparam integer WTS_LEN_W = 11;
localparam integer WTS_MAX_FRAME_LIMIT = 2000;
localparam integer WTS_DEFAULT_MAX_FRAME = 1522;
localparam integer WTS_MIN_FRAME = 64;
localparam integer WTS_FCS_BYTES = 4;
localparam integer WTS_HDR_BYTES = 64;
localparam integer WTS_FRAME_TAG_W = 4;
localparam integer WTS_VID_W = 12;
localparam integer WTS_MAC_W = 48;
localparam integer WTS_ETYPE_W = 16;
localparam integer WTS_HANDLE_W = 10;
localparam integer WTS_NUM_HANDLES = 1024;
localparam integer WTS_SEQ_W = 16;
localparam integer WTS_REASON_W = 5;

// Stream numbering: stream = 2 * port + preemptable
localparam integer WTS_STREAM_EXPRESS = 0;
localparam integer WTS_STREAM_PREEMPTABLE = 1;

// Port speed codes
localparam integer WTS_SPEED_W = 2;
localparam [1:0] WTS_SPEED_1G = 2'd0;
localparam [1:0] WTS_SPEED_2G5 = 2'd1;
localparam [1:0] WTS_SPEED_5G = 2'd2;
localparam [1:0] WTS_SPEED_10G = 2'd3;

// MAC merge verify status
localparam integer WTS_VERIFY_W = 2;
localparam [1:0] WTS_VERIFY_DISABLED = 2'd0;
localparam [1:0] WTS_VERIFY_ACTIVE = 2'd1;
localparam [1:0] WTS_VERIFY_SUCCEEDED = 2'd2;
localparam [1:0] WTS_VERIFY_FAILED = 2'd3;

// Time: {seconds 48, nanoseconds 32, fraction 32}
localparam integer WTS_TIME_W = 112;
localparam integer WTS_TIME_FRAC_LSB = 0;
localparam integer WTS_TIME_FRAC_W = 32;
localparam integer WTS_TIME_NS_LSB = 32;
localparam integer WTS_TIME_NS_W = 32;
localparam integer WTS_TIME_SEC_LSB = 64;
localparam integer WTS_TIME_SEC_W = 48;
localparam integer WTS_NS_PER_SEC = 1000000000;
// Residence counter: {nanoseconds 32, fraction 32}, never stepped
localparam integer WTS_RESID_W = 64;
// Addend: nanoseconds per cycle in units of 2^-32 ns
localparam integer WTS_ADDEND_W = 40;
localparam [39:0] WTS_ADDEND_NOMINAL = 40'h02_9AAA_AAAB;
localparam integer WTS_SUBCYCLE_W = 8;
// Cycles by which the lead time runs ahead of the distributed time
localparam integer WTS_PTP_LEAD = 8;

// Drop reasons
localparam [4:0] WTS_DROP_NONE = 5'd0;
localparam [4:0] WTS_DROP_RX_ERROR = 5'd1;
localparam [4:0] WTS_DROP_PORT_DOWN = 5'd2;
localparam [4:0] WTS_DROP_VLAN_INGRESS = 5'd3;
localparam [4:0] WTS_DROP_LINK_LOCAL = 5'd4;
localparam [4:0] WTS_DROP_NO_DEST = 5'd5;
localparam [4:0] WTS_DROP_PSFP_GATE = 5'd6;
localparam [4:0] WTS_DROP_PSFP_SDU = 5'd7;
localparam [4:0] WTS_DROP_PSFP_BLOCKED = 5'd8;
localparam [4:0] WTS_DROP_PSFP_METER = 5'd9;
localparam [4:0] WTS_DROP_FRER_DISCARD = 5'd10;
localparam [4:0] WTS_DROP_ADMIT_CELLS = 5'd11;
localparam [4:0] WTS_DROP_ADMIT_DESC = 5'd12;
localparam [4:0] WTS_DROP_REPL_FULL = 5'd13;
localparam [4:0] WTS_DROP_BUFFER_FULL = 5'd14;
localparam [4:0] WTS_DROP_QUEUE_MAX_SDU = 5'd15;
localparam [4:0] WTS_DROP_PORT_FLUSH = 5'd16;
localparam [4:0] WTS_DROP_PARSE = 5'd17;
localparam integer WTS_NUM_REASONS = 18;

// Beat record (rx to bm), one per cycle at most
localparam integer WTS_BEAT_DATA_LSB = 0;
localparam integer WTS_BEAT_STREAM_LSB = 256;
localparam integer WTS_BEAT_FIRST_LSB = 261;
localparam integer WTS_BEAT_LAST_LSB = 262;
localparam integer WTS_BEAT_BYTES_LSB = 263;
localparam integer WTS_BEAT_ERR_LSB = 269;
localparam integer WTS_BEAT_W = 270;

// Header token (rx to prs): first 64 bytes, byte i in bits [8i+7:8i]
localparam integer WTS_HDR_DATA_W = 512;
localparam integer WTS_HDR_DATA_LSB = 0;
localparam integer WTS_HDR_STREAM_LSB = 512;
localparam integer WTS_HDR_TAG_LSB = 517;
localparam integer WTS_HDR_TS_LSB = 521;
localparam integer WTS_HDR_RESID_LSB = 633;
localparam integer WTS_HDR_W = 697;

// End token (rx to prs), and end record (frer to bm)
localparam integer WTS_END_STREAM_LSB = 0;
localparam integer WTS_END_TAG_LSB = 5;
localparam integer WTS_END_LEN_LSB = 9;
localparam integer WTS_END_FCS_LSB = 20;
localparam integer WTS_END_OVERSIZE_LSB = 21;
localparam integer WTS_END_MACERR_LSB = 22;
localparam integer WTS_END_OVERFLOW_LSB = 23;
localparam integer WTS_END_GOOD_LSB = 24;
localparam integer WTS_END_REASON_LSB = 25;
localparam integer WTS_END_W = 30;

// Parsed header record (prs to fdb, psfp and frer). MAC addresses keep
// their first byte on the wire in bits [47:40].
localparam integer WTS_PH_STREAM_LSB = 0;
localparam integer WTS_PH_TAG_LSB = 5;
localparam integer WTS_PH_TS_LSB = 9;
localparam integer WTS_PH_RESID_LSB = 121;
localparam integer WTS_PH_DA_LSB = 185;
localparam integer WTS_PH_SA_LSB = 233;
localparam integer WTS_PH_VID_LSB = 281;
localparam integer WTS_PH_PCP_LSB = 293;
localparam integer WTS_PH_DEI_LSB = 296;
localparam integer WTS_PH_CLS_TAG_LSB = 297;
localparam integer WTS_PH_PRIO_TAGGED_LSB = 298;
localparam integer WTS_PH_NUM_TAGS_LSB = 299;
localparam integer WTS_PH_RTAG_LSB = 301;
localparam integer WTS_PH_RTAG_SEQ_LSB = 302;
localparam integer WTS_PH_ETYPE_LSB = 318;
localparam integer WTS_PH_PTP_LSB = 334;
localparam integer WTS_PH_PTP_EVENT_LSB = 335;
localparam integer WTS_PH_PTP_MSGTYPE_LSB = 336;
localparam integer WTS_PH_PTP_DOMAIN_LSB = 340;
localparam integer WTS_PH_PTP_FLAGS_LSB = 348;
localparam integer WTS_PH_PTP_SEQ_LSB = 364;
localparam integer WTS_PH_PTP_OFFSET_LSB = 380;
localparam integer WTS_PH_LINK_LOCAL_LSB = 386;
localparam integer WTS_PH_SID_HIT_LSB = 387;
localparam integer WTS_PH_HANDLE_LSB = 388;
localparam integer WTS_PH_DROP_LSB = 398;
localparam integer WTS_PH_W = 399;
localparam integer WTS_PTP_OFFSET_W = 6;
localparam integer WTS_NUM_TAGS_W = 2;

// Forwarding result (fdb to frer)
localparam integer WTS_FR_DEST_LSB = 0;
localparam integer WTS_FR_UNTAG_LSB = 12;
localparam integer WTS_FR_DROP_LSB = 24;
localparam integer WTS_FR_REASON_LSB = 25;
localparam integer WTS_FR_FLOOD_LSB = 30;
localparam integer WTS_FR_W = 31;

// Filter result (psfp to frer), header time
localparam integer WTS_SF_PASS_LSB = 0;
localparam integer WTS_SF_REASON_LSB = 1;
localparam integer WTS_SF_IPV_VALID_LSB = 6;
localparam integer WTS_SF_IPV_LSB = 7;
localparam integer WTS_SF_W = 10;

// Frame info record (stored at the head cell, read by tx)
localparam integer WTS_FI_VID_LSB = 0;
localparam integer WTS_FI_PCP_LSB = 12;
localparam integer WTS_FI_DEI_LSB = 15;
localparam integer WTS_FI_CLS_TAG_LSB = 16;
localparam integer WTS_FI_NUM_TAGS_LSB = 17;
localparam integer WTS_FI_RTAG_LSB = 19;
localparam integer WTS_FI_RTAG_SEQ_LSB = 20;
localparam integer WTS_FI_PTP_EVENT_LSB = 36;
localparam integer WTS_FI_PTP_OFFSET_LSB = 37;
localparam integer WTS_FI_PTP_MSGTYPE_LSB = 43;
localparam integer WTS_FI_PTP_DOMAIN_LSB = 47;
localparam integer WTS_FI_PTP_SEQ_LSB = 55;
localparam integer WTS_FI_TS_LSB = 71;
localparam integer WTS_FI_TS_W = 80;
localparam integer WTS_FI_RESID_LSB = 151;
localparam integer WTS_FI_HANDLE_VALID_LSB = 215;
localparam integer WTS_FI_HANDLE_LSB = 216;
localparam integer WTS_FI_W = 226;

// Decision record (frer to bm)
localparam integer WTS_DEC_STREAM_LSB = 0;
localparam integer WTS_DEC_TAG_LSB = 5;
localparam integer WTS_DEC_DROP_LSB = 9;
localparam integer WTS_DEC_REASON_LSB = 10;
localparam integer WTS_DEC_DEST_LSB = 15;
localparam integer WTS_DEC_PRIO_LSB = 27;
localparam integer WTS_DEC_CT_OK_LSB = 30;
localparam integer WTS_DEC_UNTAG_LSB = 31;
localparam integer WTS_DEC_RTAG_STRIP_LSB = 43;
localparam integer WTS_DEC_RTAG_INSERT_LSB = 55;
localparam integer WTS_DEC_FI_LSB = 67;
localparam integer WTS_DEC_W = 293;

// Copy descriptor (bm to qm, qm to bm)
localparam integer WTS_DESC_PORT_LSB = 0;
localparam integer WTS_DESC_TC_LSB = 4;
localparam integer WTS_DESC_HEAD_LSB = 7;
localparam integer WTS_DESC_LEN_LSB = 20;
localparam integer WTS_DESC_CT_LSB = 31;
localparam integer WTS_DESC_STREAM_LSB = 32;
localparam integer WTS_DESC_UNTAG_LSB = 37;
localparam integer WTS_DESC_RTAG_STRIP_LSB = 38;
localparam integer WTS_DESC_RTAG_INSERT_LSB = 39;
localparam integer WTS_DESC_SCHED_LSB = 40;
localparam integer WTS_DESC_W = 41;

// Read beat record (bm to tx)
localparam integer WTS_RD_DATA_LSB = 0;
localparam integer WTS_RD_STREAM_LSB = 256;
localparam integer WTS_RD_FIRST_LSB = 261;
localparam integer WTS_RD_LAST_LSB = 262;
localparam integer WTS_RD_BYTES_LSB = 263;
localparam integer WTS_RD_ERR_LSB = 269;
localparam integer WTS_RD_EDIT_LSB = 270;
localparam integer WTS_RD_LEN_LSB = 273;
localparam integer WTS_RD_FI_LSB = 284;
localparam integer WTS_RD_W = 510;
localparam integer WTS_EDIT_W = 3;
localparam integer WTS_EDIT_UNTAG = 0;
localparam integer WTS_EDIT_RTAG_STRIP = 1;
localparam integer WTS_EDIT_RTAG_INSERT = 2;
// Output FIFO space per egress stream, in read beats
localparam integer WTS_TX_CREDITS = 8;

// Statistics events
localparam integer WTS_RXS_PORT_LSB = 0;
localparam integer WTS_RXS_PMAC_LSB = 4;
localparam integer WTS_RXS_LEN_LSB = 5;
localparam integer WTS_RXS_GOOD_LSB = 16;
localparam integer WTS_RXS_FCS_LSB = 17;
localparam integer WTS_RXS_RUNT_LSB = 18;
localparam integer WTS_RXS_OVERSIZE_LSB = 19;
localparam integer WTS_RXS_MACERR_LSB = 20;
localparam integer WTS_RXS_OVERFLOW_LSB = 21;
localparam integer WTS_RXS_DOWN_LSB = 22;
localparam integer WTS_RXS_W = 23;

localparam integer WTS_TXS_PORT_LSB = 0;
localparam integer WTS_TXS_PMAC_LSB = 4;
localparam integer WTS_TXS_LEN_LSB = 5;
localparam integer WTS_TXS_ERR_LSB = 16;
localparam integer WTS_TXS_DISCARD_LSB = 17;
localparam integer WTS_TXS_W = 18;

// Drop event: one frame drop (ingress port and reason) and any number of
// copy drops, one per egress port in QMASK with its class and reason
localparam integer WTS_DROPS_PORT_LSB = 0;
localparam integer WTS_DROPS_REASON_LSB = 4;
localparam integer WTS_DROPS_FRAME_LSB = 9;
localparam integer WTS_DROPS_QMASK_LSB = 10;
localparam integer WTS_DROPS_QTC_LSB = 22;
localparam integer WTS_DROPS_QREASON_LSB = 58;
localparam integer WTS_DROPS_W = 118;

localparam integer WTS_PSFPS_FILTER_LSB = 0;
localparam integer WTS_PSFPS_MATCH_LSB = 10;
localparam integer WTS_PSFPS_PASS_LSB = 11;
localparam integer WTS_PSFPS_GATE_DROP_LSB = 12;
localparam integer WTS_PSFPS_SDU_DROP_LSB = 13;
localparam integer WTS_PSFPS_METER_DROP_LSB = 14;
localparam integer WTS_PSFPS_W = 15;

// A generation event and a whole recovery record travel in one word
localparam integer WTS_FRERS_GEN_LSB = 0;
localparam integer WTS_FRERS_HANDLE_LSB = 1;
localparam integer WTS_FRERS_HANDLE_W = WTS_HANDLE_W;
localparam integer WTS_FRERS_RCV_LSB = 11;
localparam integer WTS_FRERS_INDEX_LSB = 12;
localparam integer WTS_FRERS_INDEX_W = 8;
localparam integer WTS_FRERS_RESET_LSB = 20;
localparam integer WTS_FRERS_KIND_LSB = 21;
localparam integer WTS_FRERS_OOO_LSB = 25;
localparam integer WTS_FRERS_LOST_LSB = 26;
localparam integer WTS_FRERS_LOST_W = 6;
localparam integer WTS_FRERS_LATENT_LSB = 32;
localparam integer WTS_FRERS_LATENT_RESET_LSB = 33;
localparam integer WTS_FRERS_W = 34;
localparam [3:0] WTS_FRER_GEN_FRAME = 4'd0;
localparam [3:0] WTS_FRER_PASSED = 4'd1;
localparam [3:0] WTS_FRER_DISCARDED = 4'd2;
localparam [3:0] WTS_FRER_OUT_OF_ORDER = 4'd3;
localparam [3:0] WTS_FRER_ROGUE = 4'd4;
localparam [3:0] WTS_FRER_LOST = 4'd5;
localparam [3:0] WTS_FRER_TAGLESS = 4'd6;
localparam [3:0] WTS_FRER_RESET = 4'd7;
localparam [3:0] WTS_FRER_LATENT_ERROR = 4'd8;
localparam [3:0] WTS_FRER_LATENT_RESET = 4'd9;

// Header pipeline latencies, in cycles (even, so slot phases line up)
localparam integer WTS_PRS_LATENCY = 6;
localparam integer WTS_FDB_LATENCY = 6;
localparam integer WTS_PSFP_LATENCY = 4;
localparam integer WTS_FRER_LATENCY = 8;

// Header slots left without a header for table management, one in every period
localparam integer WTS_MGMT_SLOT_PERIOD = 16;
localparam integer WTS_MGMT_SLOT_W = 4;
