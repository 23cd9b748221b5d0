// fdb unit

module wts_fdb (
    clk,
    rst_n,
    prs_ph_valid,
    prs_ph,
    rx_slot_first,
    csr_port_learn_en,
    csr_port_ingress_filter,
    csr_learn_en,
    csr_aging_en,
    csr_aging_time,
    csr_tbl_valid,
    csr_tbl_id,
    csr_tbl_op,
    csr_tbl_index,
    csr_tbl_wdata,
    fdb_fr_valid,
    fdb_fr,
    fdb_tbl_ack,
    fdb_tbl_rdata,
    fdb_tbl_status,
    fdb_init_done,
    fdb_learn_fail
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire prs_ph_valid;
  input wire [WTS_PH_W-1:0] prs_ph;
  input wire rx_slot_first;
  input wire [NUM_PORTS-1:0] csr_port_learn_en;
  input wire [NUM_PORTS-1:0] csr_port_ingress_filter;
  input wire csr_learn_en;
  input wire csr_aging_en;
  input wire [32-1:0] csr_aging_time;
  input wire csr_tbl_valid;
  input wire [WTS_TBL_ID_W-1:0] csr_tbl_id;
  input wire [WTS_TBL_OP_W-1:0] csr_tbl_op;
  input wire [WTS_TBL_INDEX_W-1:0] csr_tbl_index;
  input wire [WTS_TBL_DATA_W-1:0] csr_tbl_wdata;
  output wire fdb_fr_valid;
  output wire [WTS_FR_W-1:0] fdb_fr;
  output wire fdb_tbl_ack;
  output wire [WTS_TBL_DATA_W-1:0] fdb_tbl_rdata;
  output wire [WTS_TBL_STATUS_W-1:0] fdb_tbl_status;
  output wire fdb_init_done;
  output wire fdb_learn_fail;

  `include "wts_fdb.vh"

  localparam integer SET_BITS_W = WTS_FDB_WAYS * WTS_FDB_ENTRY_W;
  localparam integer VLAN_ADDR_W = 12;
  localparam integer INIT_W = VLAN_ADDR_W + 1;
  localparam integer VLAN_LAST = WTS_FDB_VLANS - 1;
  localparam [INIT_W-1:0] INIT_LAST = VLAN_LAST[INIT_W-1:0];
  localparam [INIT_W-1:0] INIT_MAC_SETS = WTS_FDB_SETS[INIT_W-1:0];
  localparam [WTS_TBL_INDEX_W-1:0] VLAN_INDEX_LIMIT = WTS_FDB_VLANS[WTS_TBL_INDEX_W-1:0];
  localparam [WTS_TBL_INDEX_W-1:0] MAC_INDEX_LIMIT = WTS_FDB_ENTRIES[WTS_TBL_INDEX_W-1:0];
  localparam [WTS_MAX_PORTS-1:0] PORT_MASK = (1 << NUM_PORTS) - 1;
  localparam [WTS_FDB_VLAN_W-1:0] DEFAULT_VLAN = {1'b1, WTS_FDB_DEFAULT_FID, PORT_MASK, PORT_MASK};
  localparam integer MAC_GROUP_BIT = WTS_MAC_W - 8;

  // Init sweep
  reg [INIT_W-1:0] init_count;
  reg init_done;
  wire init_active = !init_done;
  wire init_mac_write = init_active && (init_count < INIT_MAC_SETS);

  // Table request
  reg req_valid;
  reg req_dispatched;
  reg [WTS_TBL_ID_W-1:0] req_id;
  reg [WTS_TBL_OP_W-1:0] req_op;
  reg [WTS_TBL_INDEX_W-1:0] req_index;
  reg [WTS_TBL_DATA_W-1:0] req_wdata;
  reg front_ack;
  reg [WTS_TBL_STATUS_W-1:0] front_status;
  reg [WTS_TBL_DATA_W-1:0] front_rdata;
  reg vlan_pending;
  reg vlan_read_wait;
  reg mgmt_start;
  reg [WTS_FDB_JOB_W-1:0] mgmt_job;
  wire mgmt_ack;
  wire [WTS_TBL_STATUS_W-1:0] mgmt_status;
  wire [WTS_TBL_DATA_W-1:0] mgmt_rdata;

  // VLAN RAM port
  reg vlan_en;
  reg vlan_we;
  reg [VLAN_ADDR_W-1:0] vlan_addr;
  reg [WTS_FDB_VLAN_W-1:0] vlan_wdata;
  wire [WTS_FDB_VLAN_W-1:0] vlan_rdata;
  wire vlan_mgmt_go = vlan_pending && !rx_slot_first && !prs_ph_valid;

  // Port vectors widened to the record width
  reg [WTS_MAX_PORTS-1:0] port_learn_en;
  reg [WTS_MAX_PORTS-1:0] port_ingress_filter;
  integer port;

  // Stage 1, VLAN entry
  reg s1_valid;
  reg [WTS_PORT_W-1:0] s1_port;
  reg [WTS_MAC_W-1:0] s1_da;
  reg [WTS_MAC_W-1:0] s1_sa;
  reg s1_link_local;
  reg s1_parse_drop;
  wire [WTS_MAX_PORTS-1:0] s1_member =
      vlan_rdata[WTS_FDB_VLAN_MEMBER_LSB+:WTS_MAX_PORTS] & PORT_MASK;
  wire [WTS_MAX_PORTS-1:0] s1_untag = vlan_rdata[WTS_FDB_VLAN_UNTAG_LSB+:WTS_MAX_PORTS];
  wire [WTS_FDB_FID_W-1:0] s1_fid = vlan_rdata[WTS_FDB_VLAN_FID_LSB+:WTS_FDB_FID_W];
  wire [WTS_FDB_SET_W-1:0] s1_da_set;
  wire [WTS_FDB_SET_W-1:0] s1_sa_set;
  wire s1_ingress_drop = port_ingress_filter[s1_port] && !s1_member[s1_port];
  wire s1_learn = csr_learn_en && port_learn_en[s1_port] &&
      vlan_rdata[WTS_FDB_VLAN_LEARN_LSB] && !s1_sa[MAC_GROUP_BIT] && !s1_parse_drop &&
      !s1_ingress_drop;

  // Stages 2 to 5, MAC lookups
  reg s2_valid;
  reg s3_valid;
  reg s4_valid;
  reg s5_valid;
  reg [WTS_PORT_W-1:0] s2_port;
  reg [WTS_PORT_W-1:0] s3_port;
  reg [WTS_PORT_W-1:0] s4_port;
  reg [WTS_PORT_W-1:0] s5_port;
  reg [WTS_FDB_KEY_W-1:0] s2_da_key;
  reg [WTS_FDB_KEY_W-1:0] s2_sa_key;
  reg [WTS_FDB_KEY_W-1:0] s3_sa_key;
  reg [WTS_FDB_KEY_W-1:0] s4_sa_key;
  reg [WTS_FDB_KEY_W-1:0] s5_sa_key;
  reg [WTS_FDB_SET_W-1:0] s2_da_set;
  reg [WTS_FDB_SET_W-1:0] s2_sa_set;
  reg [WTS_FDB_SET_W-1:0] s3_sa_set;
  reg [WTS_FDB_SET_W-1:0] s4_sa_set;
  reg [WTS_FDB_SET_W-1:0] s5_sa_set;
  reg [WTS_MAX_PORTS-1:0] s2_member;
  reg [WTS_MAX_PORTS-1:0] s3_member;
  reg [WTS_MAX_PORTS-1:0] s4_member;
  reg [WTS_MAX_PORTS-1:0] s2_untag;
  reg [WTS_MAX_PORTS-1:0] s3_untag;
  reg [WTS_MAX_PORTS-1:0] s4_untag;
  reg [WTS_MAX_PORTS-1:0] s5_untag;
  reg s2_link_local;
  reg s3_link_local;
  reg s4_link_local;
  reg s2_ingress_drop;
  reg s3_ingress_drop;
  reg s4_ingress_drop;
  reg s5_ingress_drop;
  reg s2_learn;
  reg s3_learn;
  reg s4_learn;
  reg s4_da_hit;
  reg s4_da_static;
  reg [WTS_MAX_PORTS-1:0] s4_da_ports;
  reg [WTS_MAX_PORTS-1:0] s5_dest;
  reg s5_link_local_drop;
  reg s5_flood;
  reg s5_learn;
  reg s5_sa_need;
  wire learn_pending;
  reg fr_valid;
  reg [WTS_FR_W-1:0] fr;
  reg [WTS_FR_W-1:0] s5_fr;
  reg [WTS_MAX_PORTS-1:0] s4_port_bit;
  reg [WTS_MAX_PORTS-1:0] s4_dest;
  reg s4_sa_need;

  // MAC ways and update engine
  wire ways_free;
  wire [WTS_FDB_WAYS-1:0] match_hit;
  wire [WTS_FDB_ENTRY_W-1:0] match_entry;
  wire [SET_BITS_W-1:0] match_entries;
  wire engine_read;
  wire [WTS_FDB_SET_W-1:0] engine_set;
  wire [WTS_FDB_KEY_W-1:0] engine_key;
  wire engine_write;
  wire shadow_valid;
  wire [WTS_FDB_SET_W-1:0] shadow_set;
  wire [WTS_FDB_WAYS-1:0] shadow_mask;
  wire [SET_BITS_W-1:0] shadow_entries;
  wire learn_fail;

  // Widen the per-port controls
  always @(*) begin
    port_learn_en = {WTS_MAX_PORTS{1'b0}};
    port_ingress_filter = {WTS_MAX_PORTS{1'b0}};
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      port_learn_en[port] = csr_port_learn_en[port];
      port_ingress_filter[port] = csr_port_ingress_filter[port];
    end
  end

  // Sweep both tables after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= {INIT_W{1'b0}};
      init_done  <= 1'b0;
    end else if (init_active) begin
      init_count <= init_count + 1'b1;
      if (init_count == INIT_LAST) begin
        init_done <= 1'b1;
      end
    end
  end

  // Hold the table request until it is answered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_dispatched <= 1'b0;
      front_ack <= 1'b0;
      front_status <= WTS_TBL_OK;
      vlan_pending <= 1'b0;
      vlan_read_wait <= 1'b0;
      mgmt_start <= 1'b0;
      mgmt_job <= WTS_FDB_JOB_LOOKUP;
    end else begin
      front_ack <= 1'b0;
      mgmt_start <= 1'b0;
      vlan_read_wait <= 1'b0;
      if (csr_tbl_valid && (csr_tbl_id == WTS_TBL_MAC || csr_tbl_id == WTS_TBL_VLAN)) begin
        req_valid <= 1'b1;
        req_dispatched <= 1'b0;
      end else if (front_ack || mgmt_ack) begin
        req_valid <= 1'b0;
      end

      // Check the operation and send it on
      if (req_valid && !req_dispatched && init_done && !front_ack && !mgmt_ack) begin
        req_dispatched <= 1'b1;
        front_status   <= WTS_TBL_OK;
        if (req_id == WTS_TBL_VLAN) begin
          if (req_op != WTS_TBL_OP_READ && req_op != WTS_TBL_OP_WRITE) begin
            front_ack <= 1'b1;
            front_status <= WTS_TBL_BAD_OP;
          end else if (req_index >= VLAN_INDEX_LIMIT) begin
            front_ack <= 1'b1;
            front_status <= WTS_TBL_BAD_INDEX;
          end else begin
            vlan_pending <= 1'b1;
          end
        end else begin
          case (req_op)
            WTS_TBL_OP_READ: begin
              if (req_index >= MAC_INDEX_LIMIT) begin
                front_ack <= 1'b1;
                front_status <= WTS_TBL_BAD_INDEX;
              end else begin
                mgmt_start <= 1'b1;
                mgmt_job   <= WTS_FDB_JOB_READ;
              end
            end
            WTS_TBL_OP_INSERT: begin
              mgmt_start <= 1'b1;
              mgmt_job   <= WTS_FDB_JOB_INSERT;
            end
            WTS_TBL_OP_DELETE: begin
              mgmt_start <= 1'b1;
              mgmt_job   <= WTS_FDB_JOB_DELETE;
            end
            WTS_TBL_OP_FLUSH: begin
              mgmt_start <= 1'b1;
              mgmt_job   <= WTS_FDB_JOB_FLUSH;
            end
            WTS_TBL_OP_LOOKUP: begin
              mgmt_start <= 1'b1;
              mgmt_job   <= WTS_FDB_JOB_LOOKUP;
            end
            default: begin
              front_ack <= 1'b1;
              front_status <= WTS_TBL_BAD_OP;
            end
          endcase
        end
      end

      // Run the VLAN operation in a cycle without a header
      if (vlan_mgmt_go) begin
        vlan_pending <= 1'b0;
        if (req_op == WTS_TBL_OP_READ) begin
          vlan_read_wait <= 1'b1;
        end else begin
          front_ack <= 1'b1;
        end
      end
      if (vlan_read_wait) begin
        front_ack <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (csr_tbl_valid) begin
      req_id <= csr_tbl_id;
      req_op <= csr_tbl_op;
      req_index <= csr_tbl_index;
      req_wdata <= csr_tbl_wdata;
    end
    front_rdata <= {WTS_TBL_DATA_W{1'b0}};
    if (vlan_read_wait) begin
      front_rdata[WTS_FDB_TD_VLAN_MEMBER_LSB+:WTS_MAX_PORTS] <=
          vlan_rdata[WTS_FDB_VLAN_MEMBER_LSB+:WTS_MAX_PORTS];
      front_rdata[WTS_FDB_TD_VLAN_UNTAG_LSB+:WTS_MAX_PORTS] <=
          vlan_rdata[WTS_FDB_VLAN_UNTAG_LSB+:WTS_MAX_PORTS];
      front_rdata[WTS_FDB_TD_VLAN_FID_LSB+:WTS_FDB_FID_W] <=
          vlan_rdata[WTS_FDB_VLAN_FID_LSB+:WTS_FDB_FID_W];
      front_rdata[WTS_FDB_TD_VLAN_LEARN_LSB] <= vlan_rdata[WTS_FDB_VLAN_LEARN_LSB];
    end
  end

  assign fdb_tbl_ack = front_ack || mgmt_ack;
  assign fdb_tbl_status = mgmt_ack ? mgmt_status : front_status;
  assign fdb_tbl_rdata = mgmt_ack ? mgmt_rdata : front_rdata;

  // Share the VLAN RAM between sweep, headers and management
  always @(*) begin
    vlan_en = 1'b0;
    vlan_we = 1'b0;
    vlan_addr = prs_ph[WTS_PH_VID_LSB+:VLAN_ADDR_W];
    vlan_wdata = {WTS_FDB_VLAN_W{1'b0}};
    vlan_wdata[WTS_FDB_VLAN_MEMBER_LSB+:WTS_MAX_PORTS] =
        req_wdata[WTS_FDB_TD_VLAN_MEMBER_LSB+:WTS_MAX_PORTS];
    vlan_wdata[WTS_FDB_VLAN_UNTAG_LSB+:WTS_MAX_PORTS] =
        req_wdata[WTS_FDB_TD_VLAN_UNTAG_LSB+:WTS_MAX_PORTS];
    vlan_wdata[WTS_FDB_VLAN_FID_LSB+:WTS_FDB_FID_W] =
        req_wdata[WTS_FDB_TD_VLAN_FID_LSB+:WTS_FDB_FID_W];
    vlan_wdata[WTS_FDB_VLAN_LEARN_LSB] = req_wdata[WTS_FDB_TD_VLAN_LEARN_LSB];
    if (init_active) begin
      vlan_en = 1'b1;
      vlan_we = 1'b1;
      vlan_addr = init_count[VLAN_ADDR_W-1:0];
      vlan_wdata = (init_count[VLAN_ADDR_W-1:0] == WTS_FDB_DEFAULT_VID) ? DEFAULT_VLAN :
          {WTS_FDB_VLAN_W{1'b0}};
    end else if (prs_ph_valid) begin
      vlan_en = 1'b1;
    end else if (vlan_mgmt_go) begin
      vlan_en   = 1'b1;
      vlan_we   = (req_op == WTS_TBL_OP_WRITE);
      vlan_addr = req_index[VLAN_ADDR_W-1:0];
    end
  end

  wts_ram_1rw #(
      .WIDTH(WTS_FDB_VLAN_W),
      .DEPTH(WTS_FDB_VLANS)
  ) u_vlan_ram (
      .clk(clk),
      .en(vlan_en),
      .we(vlan_we),
      .addr(vlan_addr),
      .wdata(vlan_wdata),
      .rdata(vlan_rdata)
  );

  // Take the header fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      fr_valid <= 1'b0;
    end else begin
      s1_valid <= prs_ph_valid && init_done;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      fr_valid <= s5_valid;
    end
  end

  always @(posedge clk) begin
    s1_port <= prs_ph[WTS_PH_STREAM_LSB+1+:WTS_PORT_W];
    s1_da <= prs_ph[WTS_PH_DA_LSB+:WTS_MAC_W];
    s1_sa <= prs_ph[WTS_PH_SA_LSB+:WTS_MAC_W];
    s1_link_local <= prs_ph[WTS_PH_LINK_LOCAL_LSB];
    s1_parse_drop <= prs_ph[WTS_PH_DROP_LSB];
  end

  // Hash both keys under the FID
  wts_fdb_hash u_da_hash (
      .key({s1_fid, s1_da}),
      .set(s1_da_set)
  );

  wts_fdb_hash u_sa_hash (
      .key({s1_fid, s1_sa}),
      .set(s1_sa_set)
  );

  always @(posedge clk) begin
    s2_port <= s1_port;
    s2_da_key <= {s1_fid, s1_da};
    s2_sa_key <= {s1_fid, s1_sa};
    s2_da_set <= s1_da_set;
    s2_sa_set <= s1_sa_set;
    s2_member <= s1_member;
    s2_untag <= s1_untag;
    s2_link_local <= s1_link_local;
    s2_ingress_drop <= s1_ingress_drop;
    s2_learn <= s1_learn;

    // Read the SA set while the DA set comes out
    s3_port <= s2_port;
    s3_sa_key <= s2_sa_key;
    s3_sa_set <= s2_sa_set;
    s3_member <= s2_member;
    s3_untag <= s2_untag;
    s3_link_local <= s2_link_local;
    s3_ingress_drop <= s2_ingress_drop;
    s3_learn <= s2_learn;

    // Keep the DA match
    s4_port <= s3_port;
    s4_sa_key <= s3_sa_key;
    s4_sa_set <= s3_sa_set;
    s4_member <= s3_member;
    s4_untag <= s3_untag;
    s4_link_local <= s3_link_local;
    s4_ingress_drop <= s3_ingress_drop;
    s4_learn <= s3_learn;
    s4_da_hit <= |match_hit;
    s4_da_static <= match_entry[WTS_FDB_STATIC_LSB];
    s4_da_ports <= match_entry[WTS_FDB_PORTS_LSB+:WTS_MAX_PORTS];

    // Keep the SA verdict and the destination mask
    s5_port <= s4_port;
    s5_sa_key <= s4_sa_key;
    s5_sa_set <= s4_sa_set;
    s5_untag <= s4_untag;
    s5_ingress_drop <= s4_ingress_drop;
    s5_dest <= s4_dest;
    s5_link_local_drop <= s4_link_local && !(s4_da_hit && s4_da_static);
    s5_flood <= !s4_da_hit;
    s5_learn <= s4_learn;
    s5_sa_need <= s4_sa_need;
  end

  // Limit the destinations to the member set, never back to the ingress port
  always @(*) begin
    s4_port_bit = {WTS_MAX_PORTS{1'b0}};
    s4_port_bit[s4_port] = 1'b1;
    s4_dest = (s4_da_hit ? s4_da_ports : s4_member) & s4_member & ~s4_port_bit;
    s4_sa_need = 1'b1;
    if (|match_hit) begin
      s4_sa_need = !match_entry[WTS_FDB_STATIC_LSB] &&
          (!match_entry[WTS_FDB_AGE_LSB] ||
           match_entry[WTS_FDB_PORTS_LSB+:WTS_MAX_PORTS] != s4_port_bit);
    end
  end

  // Pick the drop reason in priority order
  always @(*) begin
    s5_fr = {WTS_FR_W{1'b0}};

    // Pass the whole untagged set, because frer applies it after any split
    s5_fr[WTS_FR_UNTAG_LSB+:WTS_MAX_PORTS] = s5_untag;

    if (s5_ingress_drop) begin
      s5_fr[WTS_FR_DROP_LSB] = 1'b1;
      s5_fr[WTS_FR_REASON_LSB+:WTS_REASON_W] = WTS_DROP_VLAN_INGRESS;
    end else if (s5_link_local_drop) begin
      s5_fr[WTS_FR_DROP_LSB] = 1'b1;
      s5_fr[WTS_FR_REASON_LSB+:WTS_REASON_W] = WTS_DROP_LINK_LOCAL;
    end else if (s5_dest == {WTS_MAX_PORTS{1'b0}}) begin
      s5_fr[WTS_FR_DROP_LSB] = 1'b1;
      s5_fr[WTS_FR_REASON_LSB+:WTS_REASON_W] = WTS_DROP_NO_DEST;
    end else begin
      s5_fr[WTS_FR_DEST_LSB+:WTS_MAX_PORTS] = s5_dest;
      s5_fr[WTS_FR_FLOOD_LSB] = s5_flood;
    end
  end

  always @(posedge clk) begin
    fr <= s5_fr;
  end

  assign fdb_fr_valid = fr_valid;
  assign fdb_fr = fr;
  assign fdb_init_done = init_done;
  assign fdb_learn_fail = learn_fail;

  wts_fdb_ways u_ways (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_mac_write),
      .init_set(init_count[WTS_FDB_SET_W-1:0]),
      .da_read(s2_valid),
      .da_set(s2_da_set),
      .da_key(s2_da_key),
      .sa_read(s3_valid),
      .sa_set(s3_sa_set),
      .sa_key(s3_sa_key),
      .engine_read(engine_read),
      .engine_set(engine_set),
      .engine_key(engine_key),
      .engine_write(engine_write),
      .shadow_valid(shadow_valid),
      .shadow_set(shadow_set),
      .shadow_mask(shadow_mask),
      .shadow_entries(shadow_entries),
      .ways_free(ways_free),
      .match_hit(match_hit),
      .match_entry(match_entry),
      .match_entries(match_entries)
  );

  wts_fdb_update #(
      .NUM_PORTS(NUM_PORTS)
  ) u_update (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .ways_free(ways_free),
      .match_hit(match_hit),
      .match_entry(match_entry),
      .match_entries(match_entries),
      .engine_read(engine_read),
      .engine_set(engine_set),
      .engine_key(engine_key),
      .engine_write(engine_write),
      .shadow_valid(shadow_valid),
      .shadow_set(shadow_set),
      .shadow_mask(shadow_mask),
      .shadow_entries(shadow_entries),
      .learn_push(s5_valid && s5_learn && (s5_sa_need || learn_pending)),
      .learn_key(s5_sa_key),
      .learn_set(s5_sa_set),
      .learn_port(s5_port),
      .probe_key(s5_sa_key),
      .probe_pending(learn_pending),
      .csr_aging_en(csr_aging_en),
      .csr_aging_time(csr_aging_time),
      .mgmt_start(mgmt_start),
      .mgmt_job(mgmt_job),
      .mgmt_index(req_index[WTS_FDB_SET_W+WTS_FDB_WAY_W-1:0]),
      .mgmt_wdata(req_wdata),
      .mgmt_ack(mgmt_ack),
      .mgmt_status(mgmt_status),
      .mgmt_rdata(mgmt_rdata),
      .learn_fail(learn_fail)
  );

endmodule
