// Transmission selection definitions

// Hold-off after a grant, so the next decision of the stream falls in the
// fourth cycle after it, when bm has seen the dequeue
localparam integer WTS_TAS_HOLD_COUNT_W = 2;
localparam [1:0] WTS_TAS_HOLD_COUNT_INIT = 2'd2;

// Shaper credit in bytes with 20 fraction bits, two's complement
localparam integer WTS_TAS_CREDIT_FRAC_W = 20;
localparam integer WTS_TAS_CREDIT_W = 40;
localparam integer WTS_TAS_SLOPE_W = 32;
// Wire bytes beyond the stored length (FCS, then preamble, SFD and gap)
localparam integer WTS_TAS_FCS_BYTES = 4;
localparam integer WTS_TAS_WIRE_OVERHEAD = 20;
localparam integer WTS_TAS_WIRE_W = 12;
// Length charged for a cut-through copy when its class has no maximum SDU
localparam [10:0] WTS_TAS_CT_CHARGE_LEN = 11'd1518;

// Register window, per port at WTS_WIN_TAS + port * WTS_TAS_PORT_STRIDE
localparam [11:0] WTS_TAS_REG_GATE_CTRL = 12'h000;
localparam [11:0] WTS_TAS_REG_ADMIN_GATE_STATES = 12'h004;
localparam [11:0] WTS_TAS_REG_ADMIN_LIST_LEN = 12'h008;
localparam [11:0] WTS_TAS_REG_ADMIN_CYCLE_TIME = 12'h00C;
localparam [11:0] WTS_TAS_REG_ADMIN_CYCLE_EXT = 12'h010;
localparam [11:0] WTS_TAS_REG_ADMIN_BASE_NS = 12'h014;
localparam [11:0] WTS_TAS_REG_ADMIN_BASE_SEC_LO = 12'h018;
localparam [11:0] WTS_TAS_REG_ADMIN_BASE_SEC_HI = 12'h01C;
localparam [11:0] WTS_TAS_REG_OPER_GATE_STATES = 12'h020;
localparam [11:0] WTS_TAS_REG_OPER_LIST_LEN = 12'h024;
localparam [11:0] WTS_TAS_REG_OPER_CYCLE_TIME = 12'h028;
localparam [11:0] WTS_TAS_REG_OPER_CYCLE_EXT = 12'h02C;
localparam [11:0] WTS_TAS_REG_OPER_BASE_NS = 12'h030;
localparam [11:0] WTS_TAS_REG_OPER_BASE_SEC_LO = 12'h034;
localparam [11:0] WTS_TAS_REG_OPER_BASE_SEC_HI = 12'h038;
localparam [11:0] WTS_TAS_REG_CHANGE_TIME_NS = 12'h03C;
localparam [11:0] WTS_TAS_REG_CHANGE_TIME_SEC_LO = 12'h040;
localparam [11:0] WTS_TAS_REG_CHANGE_TIME_SEC_HI = 12'h044;
localparam [11:0] WTS_TAS_REG_STATUS = 12'h048;
localparam [11:0] WTS_TAS_REG_CHANGE_ERRORS = 12'h04C;
localparam [11:0] WTS_TAS_REG_LATE_FRAMES = 12'h050;
// OPER_MAX_SDU of class tc at this offset plus 4 * tc
localparam [11:0] WTS_TAS_REG_OPER_MAX_SDU = 12'h060;

// GATE_CTRL fields
localparam integer WTS_TAS_GATE_CTRL_ENABLE = 0;
localparam integer WTS_TAS_GATE_CTRL_CONFIG_CHANGE = 1;

// STATUS fields
localparam integer WTS_TAS_STATUS_CONFIG_PENDING = 0;
localparam integer WTS_TAS_STATUS_OPER_VALID = 1;
localparam integer WTS_TAS_STATUS_COPY_BACK = 2;
localparam integer WTS_TAS_STATUS_CHANGE_KNOWN = 3;
localparam integer WTS_TAS_STATUS_HOLD = 4;
localparam integer WTS_TAS_STATUS_W = 5;

// Field widths and reset values
localparam integer WTS_TAS_LIST_LEN_W = 9;
localparam integer WTS_TAS_SEC_HI_W = 16;
localparam [7:0] WTS_TAS_GATES_OPEN = 8'hFF;
localparam integer WTS_TAS_COUNT_W = 32;

// Gate list table entry (table id WTS_TBL_GATE_LIST). The index is
// port * 256 + entry for the admin list, plus 0x8000 for the operational list.
localparam integer WTS_TAS_ENTRY_INDEX_W = 8;
localparam integer WTS_TAS_LIST_DEPTH = 256;
localparam integer WTS_TAS_TBL_PORT_LSB = 8;
localparam integer WTS_TAS_TBL_OPER_BIT = 15;
localparam integer WTS_TAS_ENTRY_GATES_LSB = 0;
localparam integer WTS_TAS_ENTRY_OP_LSB = 8;
localparam integer WTS_TAS_ENTRY_OP_W = 2;
localparam integer WTS_TAS_ENTRY_INTERVAL_LSB = 32;
localparam integer WTS_TAS_INTERVAL_W = 32;
localparam [1:0] WTS_TAS_OP_SET = 2'd0;
localparam [1:0] WTS_TAS_OP_SET_HOLD = 2'd1;
localparam [1:0] WTS_TAS_OP_SET_RELEASE = 2'd2;

// List RAM word: {interval, operation, gates}, two banks per port
localparam integer WTS_TAS_WORD_GATES_LSB = 0;
localparam integer WTS_TAS_WORD_OP_LSB = 8;
localparam integer WTS_TAS_WORD_INTERVAL_LSB = 10;
localparam integer WTS_TAS_WORD_W = 42;
localparam integer WTS_TAS_RAM_DEPTH = 512;
localparam integer WTS_TAS_RAM_ADDR_W = 9;

// Schedule time: {seconds 48, nanoseconds 30}, ordered as one number
localparam integer WTS_TAS_TIME_W = 78;
localparam integer WTS_TAS_NS_W = 30;
localparam integer WTS_TAS_SEC_W = 48;
localparam [29:0] WTS_TAS_NS_PER_SEC = 30'd1000000000;

// Schedule offset: nanoseconds on a count of the lead time that wraps at
// 2^36. Two offsets compare through the sign of their difference, which is
// exact while they lie less than 2^35 ns apart.
localparam integer WTS_TAS_OFF_W = 36;
// A change time this far ahead of the lead time or more is not yet given to
// the event generators
localparam integer WTS_TAS_NEAR_W = 20;
// Held and reported closes lie within the horizon of the present, so they
// keep only the low bits of their offset. A report also says whether its close
// has passed or lies at or beyond the horizon.
localparam integer WTS_TAS_CLOSE_W = 18;
localparam integer WTS_TAS_REPORT_W = WTS_TAS_CLOSE_W + 2;
localparam integer WTS_TAS_REPORT_PAST = WTS_TAS_CLOSE_W;
localparam integer WTS_TAS_REPORT_BEYOND = WTS_TAS_CLOSE_W + 1;

// Schedule limits in ns
localparam [31:0] WTS_TAS_SETUP_NS = 32'd2000;
localparam [31:0] WTS_TAS_MIN_INTERVAL = 32'd64;

// Lookahead slots per port
localparam integer WTS_TAS_SLOTS = 4;
localparam integer WTS_TAS_SLOT_W = 2;

// Event kinds in a lookahead slot
localparam [1:0] WTS_TAS_EVENT_ENTRY = 2'd0;
localparam [1:0] WTS_TAS_EVENT_CYCLE = 2'd1;
localparam [1:0] WTS_TAS_EVENT_CHANGE = 2'd2;

// Cycles from lookahead decision to tas_gate_state
localparam integer WTS_TAS_OUT_DELAY = 3;
// The hold request leaves one cycle ahead of the gates, because wts_pre
// registers it once more on its way to mac_hold_req, and the hold runs walk
// one cycle behind the lead time
localparam integer WTS_TAS_HOLD_DELAY = 1;
localparam integer WTS_TAS_ADVANCE_W = 16;

// Guard band
// Nanoseconds from the decision cycle to the first word on the MAC
localparam [31:0] WTS_TAS_START_NS = 32'd100;
// Stored length assumed for a cut-through head whose class has no maximum SDU
localparam [10:0] WTS_TAS_CT_GUARD_LEN = 11'd1996;
// Time left before a close in ns, saturated
localparam integer WTS_TAS_BUDGET_W = 16;
// The close tracker reads no event beyond the lead time plus this horizon in
// ns, where every close gives a saturated room at every speed
localparam [31:0] WTS_TAS_HORIZON_NS = 32'd65536;
// Wire bytes that fit in the budget, saturated
localparam integer WTS_TAS_ROOM_W = 12;
// Wire bytes of a frame: max(L + 4, 64) + 20 = max(L + 24, 84)
localparam [11:0] WTS_TAS_GUARD_OVERHEAD = 12'd24;
localparam [11:0] WTS_TAS_GUARD_MIN_WIRE = 12'd84;

// Start control: frames granted and not started per stream, the linear
// nanosecond count, and the express wire bytes not yet taken by the MAC
localparam integer WTS_TAS_START_DEPTH = 8;
localparam integer WTS_TAS_START_PTR_W = 3;
localparam integer WTS_TAS_LIN_W = 32;
localparam integer WTS_TAS_PEND_W = 16;
localparam [15:0] WTS_TAS_WORD_BYTES = 16'd8;
// Bytes that the egress edits can add to a frame (a pushed tag and an R-TAG)
localparam [10:0] WTS_TAS_EDIT_MAX = 11'd10;
// Nanoseconds per wire byte as (bytes * scale) >> 16, rounded down
localparam integer WTS_TAS_NS_SCALE_W = 20;
localparam integer WTS_TAS_NS_SCALE_SHIFT = 16;
localparam [19:0] WTS_TAS_NS_SCALE_1G = 20'd524288;
localparam [19:0] WTS_TAS_NS_SCALE_2G5 = 20'd209715;
localparam [19:0] WTS_TAS_NS_SCALE_5G = 20'd104857;
localparam [19:0] WTS_TAS_NS_SCALE_10G = 20'd52428;
// Bytes held by the express MAC, in 1/16 bytes, saturating at 4,095 bytes
localparam integer WTS_TAS_HELD_W = 12;
localparam integer WTS_TAS_HELD_FRAC_W = 4;
// Advance of the distributed time per cycle for the held count, saturating
localparam integer WTS_TAS_HELD_STEP_W = 4;
// Line drain in 1/16 bytes per ns
localparam [4:0] WTS_TAS_HELD_RATE_1G = 5'd2;
localparam [4:0] WTS_TAS_HELD_RATE_2G5 = 5'd5;
localparam [4:0] WTS_TAS_HELD_RATE_5G = 5'd10;
localparam [4:0] WTS_TAS_HELD_RATE_10G = 5'd20;
// Lead of the linear count over the distributed time, in cycles
localparam integer WTS_TAS_LIN_LEAD = 4;

// Operational maximum SDU: longest window of a class in ns, saturated, and
// the time and bytes it must leave for the start and the frame overhead.
// Saturating at 32,767 ns is enough, because every window from 16,751 ns on
// gives the largest limit even at 1 Gb/s.
localparam integer WTS_TAS_WINDOW_W = 15;
localparam [15:0] WTS_TAS_WINDOW_START_NS = 16'd103;
localparam [11:0] WTS_TAS_WINDOW_OVERHEAD = 12'd34;
localparam [10:0] WTS_TAS_WINDOW_SDU_MAX = 11'd2047;

// Divider
localparam integer WTS_TAS_DIV_W = 81;
localparam integer WTS_TAS_DIV_DIGITS = 27;
localparam integer WTS_TAS_DIV_CHUNK_W = 12;
localparam integer WTS_TAS_DIV_CHUNKS = 4;
