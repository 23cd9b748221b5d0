// Parser and stream identification definitions

// EtherTypes and header offsets
localparam [15:0] WTS_ETYPE_CTAG = 16'h8100;
localparam [15:0] WTS_ETYPE_STAG = 16'h88A8;
localparam [15:0] WTS_ETYPE_PTP = 16'h88F7;
localparam integer WTS_ETYPE_OFFSET = 12;
localparam integer WTS_VLAN_TAG_BYTES = 4;
localparam integer WTS_RTAG_BYTES = 6;
localparam integer WTS_RTAG_SEQ_OFFSET = 4;
localparam integer WTS_PTP_DOMAIN_OFFSET = 4;
localparam integer WTS_PTP_FLAGS_OFFSET = 6;
localparam integer WTS_PTP_SEQ_OFFSET = 30;
localparam [3:0] WTS_PTP_LAST_EVENT = 4'd3;
localparam integer WTS_MAX_VLAN_TAGS = 2;

// Link-local destinations 01-80-C2-00-00-00 to 01-80-C2-00-00-0F
localparam [43:0] WTS_LINK_LOCAL_PREFIX = 44'h0180_C200_000;

// Stream identification table geometry
localparam integer WTS_SID_HALVES = 2;
localparam integer WTS_SID_SETS = 512;
localparam integer WTS_SID_SET_W = 9;
localparam integer WTS_SID_WAYS = 2;
localparam integer WTS_SID_HALF_ENTRIES = WTS_SID_SETS * WTS_SID_WAYS;
localparam integer WTS_SID_ENTRIES = WTS_SID_HALVES * WTS_SID_HALF_ENTRIES;

// Key {type, VID, MAC} and the two hash polynomials (x^9 implied)
localparam integer WTS_SID_KEY_W = 1 + WTS_VID_W + WTS_MAC_W;
localparam [8:0] WTS_SID_POLY_HALF0 = 9'h011;
localparam [8:0] WTS_SID_POLY_HALF1 = 9'h059;
localparam WTS_SID_TYPE_NULL = 1'b0;
localparam WTS_SID_TYPE_SMAC = 1'b1;

// Entry as stored, one way
localparam integer WTS_SID_E_MAC_LSB = 0;
localparam integer WTS_SID_E_VID_LSB = 48;
localparam integer WTS_SID_E_HANDLE_LSB = 60;
localparam integer WTS_SID_E_TYPE_LSB = 70;
localparam integer WTS_SID_E_VALID_LSB = 71;
localparam integer WTS_SID_E_W = 72;
localparam integer WTS_SID_WORD_W = WTS_SID_WAYS * WTS_SID_E_W;

// Entry in TBL_DATA0..3
localparam integer WTS_SID_T_MAC_LSB = 0;
localparam integer WTS_SID_T_VID_LSB = 48;
localparam integer WTS_SID_T_HANDLE_LSB = 64;
localparam integer WTS_SID_T_TYPE_LSB = 80;
localparam integer WTS_SID_T_VALID_LSB = 95;
