// fdb table layouts

// MAC table geometry
localparam integer WTS_FDB_WAYS = 4;
localparam integer WTS_FDB_WAY_W = 2;
localparam integer WTS_FDB_SETS = 2048;
localparam integer WTS_FDB_SET_W = 11;
localparam integer WTS_FDB_ENTRIES = WTS_FDB_WAYS * WTS_FDB_SETS;
localparam integer WTS_FDB_FID_W = 12;
localparam integer WTS_FDB_KEY_W = WTS_FDB_FID_W + WTS_MAC_W;

// MAC entry, one per way and set
localparam integer WTS_FDB_MAC_LSB = 0;
localparam integer WTS_FDB_FID_LSB = 48;
localparam integer WTS_FDB_PORTS_LSB = 60;
localparam integer WTS_FDB_AGE_LSB = 72;
localparam integer WTS_FDB_STATIC_LSB = 73;
localparam integer WTS_FDB_VALID_LSB = 74;
localparam integer WTS_FDB_ENTRY_W = 75;

// VLAN entry, indexed by VID
localparam integer WTS_FDB_VLANS = 4096;
localparam integer WTS_FDB_VLAN_MEMBER_LSB = 0;
localparam integer WTS_FDB_VLAN_UNTAG_LSB = 12;
localparam integer WTS_FDB_VLAN_FID_LSB = 24;
localparam integer WTS_FDB_VLAN_LEARN_LSB = 36;
localparam integer WTS_FDB_VLAN_W = 37;
localparam [11:0] WTS_FDB_DEFAULT_VID = 12'd1;
localparam [11:0] WTS_FDB_DEFAULT_FID = 12'd1;

// MAC table request and response data
localparam integer WTS_FDB_TD_MAC_LSB = 0;
localparam integer WTS_FDB_TD_FID_LSB = 48;
localparam integer WTS_FDB_TD_PORTS_LSB = 64;
localparam integer WTS_FDB_TD_STATIC_LSB = 80;
localparam integer WTS_FDB_TD_AGE_LSB = 81;
localparam integer WTS_FDB_TD_FLUSH_PORT_LSB = 88;
localparam integer WTS_FDB_TD_FLUSH_FID_LSB = 89;
localparam integer WTS_FDB_TD_VALID_LSB = 95;
localparam integer WTS_FDB_TD_SET_LSB = 96;
localparam integer WTS_FDB_TD_WAY_LSB = 112;
localparam integer WTS_FDB_TD_COUNT_LSB = 0;
localparam integer WTS_FDB_TD_COUNT_W = 14;

// VLAN table request and response data
localparam integer WTS_FDB_TD_VLAN_MEMBER_LSB = 0;
localparam integer WTS_FDB_TD_VLAN_UNTAG_LSB = 16;
localparam integer WTS_FDB_TD_VLAN_FID_LSB = 32;
localparam integer WTS_FDB_TD_VLAN_LEARN_LSB = 48;

// Aging sweep, two sets due every AGING_TIME periods of 375 cycles
localparam integer WTS_FDB_AGE_PRESCALE = 375;
localparam integer WTS_FDB_AGE_PRESCALE_W = 9;
localparam integer WTS_FDB_AGE_SETS_PER_TICK = 2;
localparam integer WTS_FDB_AGE_OWED_W = 4;

// Learn request queue, sized for a burst of new stations in consecutive slots
localparam integer WTS_FDB_LEARN_DEPTH = 16;

// Update engine jobs
localparam integer WTS_FDB_JOB_W = 3;
localparam [2:0] WTS_FDB_JOB_LEARN = 3'd0;
localparam [2:0] WTS_FDB_JOB_AGE = 3'd1;
localparam [2:0] WTS_FDB_JOB_INSERT = 3'd2;
localparam [2:0] WTS_FDB_JOB_DELETE = 3'd3;
localparam [2:0] WTS_FDB_JOB_LOOKUP = 3'd4;
localparam [2:0] WTS_FDB_JOB_READ = 3'd5;
localparam [2:0] WTS_FDB_JOB_FLUSH = 3'd6;

// Update engine states
localparam integer WTS_FDB_ENG_W = 2;
localparam [1:0] WTS_FDB_ENG_IDLE = 2'd0;
localparam [1:0] WTS_FDB_ENG_DECIDE = 2'd1;
localparam [1:0] WTS_FDB_ENG_WRITE = 2'd2;

// Who read the MAC ways in the previous cycle
localparam integer WTS_FDB_READ_W = 2;
localparam [1:0] WTS_FDB_READ_NONE = 2'd0;
localparam [1:0] WTS_FDB_READ_DA = 2'd1;
localparam [1:0] WTS_FDB_READ_SA = 2'd2;
localparam [1:0] WTS_FDB_READ_ENGINE = 2'd3;
