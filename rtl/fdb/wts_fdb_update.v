// MAC table update engine

module wts_fdb_update (
    clk,
    rst_n,
    init_done,
    ways_free,
    match_hit,
    match_entry,
    match_entries,
    engine_read,
    engine_set,
    engine_key,
    engine_write,
    shadow_valid,
    shadow_set,
    shadow_mask,
    shadow_entries,
    learn_push,
    learn_key,
    learn_set,
    learn_port,
    probe_key,
    probe_pending,
    csr_aging_en,
    csr_aging_time,
    mgmt_start,
    mgmt_job,
    mgmt_index,
    mgmt_wdata,
    mgmt_ack,
    mgmt_status,
    mgmt_rdata,
    learn_fail
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_fdb.vh"

  localparam integer SET_BITS_W = WTS_FDB_WAYS * WTS_FDB_ENTRY_W;
  localparam [WTS_FDB_SET_W-1:0] LAST_SET = {WTS_FDB_SET_W{1'b1}};
  localparam [WTS_MAX_PORTS-1:0] PORT_MASK = (1 << NUM_PORTS) - 1;
  localparam integer FAIL_W = 2;

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire ways_free;
  input wire [WTS_FDB_WAYS-1:0] match_hit;
  input wire [WTS_FDB_ENTRY_W-1:0] match_entry;
  input wire [SET_BITS_W-1:0] match_entries;
  output reg engine_read;
  output reg [WTS_FDB_SET_W-1:0] engine_set;
  output reg [WTS_FDB_KEY_W-1:0] engine_key;
  output reg engine_write;
  output reg shadow_valid;
  output reg [WTS_FDB_SET_W-1:0] shadow_set;
  output reg [WTS_FDB_WAYS-1:0] shadow_mask;
  output reg [SET_BITS_W-1:0] shadow_entries;
  input wire learn_push;
  input wire [WTS_FDB_KEY_W-1:0] learn_key;
  input wire [WTS_FDB_SET_W-1:0] learn_set;
  input wire [WTS_PORT_W-1:0] learn_port;
  input wire [WTS_FDB_KEY_W-1:0] probe_key;
  output wire probe_pending;
  input wire csr_aging_en;
  input wire [32-1:0] csr_aging_time;
  input wire mgmt_start;
  input wire [WTS_FDB_JOB_W-1:0] mgmt_job;
  input wire [WTS_FDB_SET_W+WTS_FDB_WAY_W-1:0] mgmt_index;
  input wire [WTS_TBL_DATA_W-1:0] mgmt_wdata;
  output reg mgmt_ack;
  output reg [WTS_TBL_STATUS_W-1:0] mgmt_status;
  output reg [WTS_TBL_DATA_W-1:0] mgmt_rdata;
  output wire learn_fail;

  // Management request
  reg mgmt_pending;
  reg [WTS_FDB_JOB_W-1:0] mgmt_type;
  reg [WTS_FDB_KEY_W-1:0] mgmt_key;
  reg [WTS_FDB_SET_W-1:0] mgmt_set;
  reg [WTS_FDB_WAY_W-1:0] mgmt_way;
  reg [WTS_MAX_PORTS-1:0] mgmt_ports;
  reg mgmt_static;
  reg flush_by_port;
  reg flush_by_fid;
  reg [WTS_FDB_TD_COUNT_W-1:0] flush_count;
  wire [WTS_FDB_SET_W-1:0] start_set;

  // Engine job
  reg [WTS_FDB_ENG_W-1:0] state;
  reg [WTS_FDB_JOB_W-1:0] job_type;
  reg [WTS_PORT_W-1:0] job_port;
  reg [WTS_FDB_KEY_W-1:0] job_key;
  reg job_last;
  reg [WTS_FDB_SET_W-1:0] age_set;

  // Sources
  wire age_owed;
  wire age_taken;
  wire learn_valid;
  wire [WTS_FDB_KEY_W-1:0] learn_head_key;
  wire [WTS_FDB_SET_W-1:0] learn_head_set;
  wire [WTS_PORT_W-1:0] learn_head_port;
  wire learn_pop;
  wire learn_push_fail;
  reg kill_key_valid;
  reg kill_all;
  wire probe_waiting;

  // Decision
  reg [SET_BITS_W-1:0] new_entries;
  reg [WTS_FDB_WAYS-1:0] new_mask;
  reg [WTS_FDB_WAYS-1:0] first_free;
  reg [WTS_FDB_WAYS-1:0] first_dynamic;
  reg [WTS_FDB_WAYS-1:0] target;
  reg [WTS_FDB_WAY_W-1:0] hit_way;
  reg [WTS_FDB_WAY_W-1:0] target_way;
  reg [WTS_FDB_ENTRY_W-1:0] entry;
  reg [WTS_FDB_ENTRY_W-1:0] made_entry;
  reg [WTS_MAX_PORTS-1:0] port_bit;
  reg [WTS_FDB_TD_COUNT_W-1:0] removed;
  reg decide_fail;
  reg [WTS_TBL_STATUS_W-1:0] decide_status;
  reg [WTS_TBL_DATA_W-1:0] decide_rdata;
  reg [FAIL_W-1:0] fail_owed;
  integer way;

  wire mgmt_job_ready = mgmt_pending;
  wire idle_start = (state == WTS_FDB_ENG_IDLE) && ways_free && init_done &&
      (mgmt_job_ready || age_owed || learn_valid);
  wire start_mgmt = idle_start && mgmt_job_ready;
  wire start_age = idle_start && !mgmt_job_ready && age_owed;
  wire start_learn = idle_start && !mgmt_job_ready && !age_owed;
  wire deciding = (state == WTS_FDB_ENG_DECIDE);
  wire writing = (state == WTS_FDB_ENG_WRITE) && ways_free;
  wire job_is_mgmt = (job_type != WTS_FDB_JOB_LEARN) && (job_type != WTS_FDB_JOB_AGE);
  wire any_hit = |match_hit;

  // A station with a request still queued or being written must not be judged
  // from the table alone, because its lookup may predate that write.
  assign probe_pending = probe_waiting || (state != WTS_FDB_ENG_IDLE &&
      job_type == WTS_FDB_JOB_LEARN && job_key == probe_key);

  assign age_taken = start_age;
  assign learn_pop = start_learn;

  // Hash the management key
  wts_fdb_hash u_mgmt_hash (
      .key(mgmt_wdata[WTS_FDB_TD_MAC_LSB+:WTS_FDB_KEY_W]),
      .set(start_set)
  );

  wts_fdb_learn_queue u_learn_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(learn_push),
      .push_key(learn_key),
      .push_set(learn_set),
      .push_port(learn_port),
      .push_fail(learn_push_fail),
      .pop(learn_pop),
      .head_valid(learn_valid),
      .head_key(learn_head_key),
      .head_set(learn_head_set),
      .head_port(learn_head_port),
      .kill_key_valid(kill_key_valid),
      .kill_key(mgmt_key),
      .kill_all(kill_all),
      .probe_key(probe_key),
      .probe_waiting(probe_waiting)
  );

  wts_fdb_age_timer u_age_timer (
      .clk(clk),
      .rst_n(rst_n),
      .enable(csr_aging_en && init_done),
      .aging_time(csr_aging_time),
      .visit_taken(age_taken),
      .visit_owed(age_owed)
  );

  // Latch the management request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_pending <= 1'b0;
      mgmt_type <= WTS_FDB_JOB_LOOKUP;
      mgmt_set <= {WTS_FDB_SET_W{1'b0}};
      flush_count <= {WTS_FDB_TD_COUNT_W{1'b0}};
    end else begin
      if (mgmt_start) begin
        mgmt_pending <= 1'b1;
        mgmt_type <= mgmt_job;
        flush_count <= {WTS_FDB_TD_COUNT_W{1'b0}};
        if (mgmt_job == WTS_FDB_JOB_READ) begin
          mgmt_set <= mgmt_index[WTS_FDB_SET_W-1:0];
        end else if (mgmt_job == WTS_FDB_JOB_FLUSH) begin
          mgmt_set <= {WTS_FDB_SET_W{1'b0}};
        end else begin
          mgmt_set <= start_set;
        end
      end else begin
        if (start_mgmt && mgmt_type != WTS_FDB_JOB_FLUSH) begin
          mgmt_pending <= 1'b0;
        end
        if (start_mgmt && mgmt_type == WTS_FDB_JOB_FLUSH) begin
          mgmt_pending <= 1'b0;
          mgmt_set <= mgmt_set + 1'b1;
        end
        if (deciding && job_type == WTS_FDB_JOB_FLUSH) begin
          flush_count <= flush_count + removed;
          if (!job_last) begin
            mgmt_pending <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mgmt_start) begin
      mgmt_key <= mgmt_wdata[WTS_FDB_TD_MAC_LSB+:WTS_FDB_KEY_W];
      mgmt_way <= mgmt_index[WTS_FDB_SET_W+:WTS_FDB_WAY_W];
      mgmt_ports <= mgmt_wdata[WTS_FDB_TD_PORTS_LSB+:WTS_MAX_PORTS] & PORT_MASK;
      mgmt_static <= mgmt_wdata[WTS_FDB_TD_STATIC_LSB];
      flush_by_port <= mgmt_wdata[WTS_FDB_TD_FLUSH_PORT_LSB];
      flush_by_fid <= mgmt_wdata[WTS_FDB_TD_FLUSH_FID_LSB];
    end
  end

  // Choose the set to read
  always @(*) begin
    engine_read = idle_start;
    engine_set = learn_head_set;
    engine_key = learn_head_key;
    kill_key_valid = 1'b0;
    kill_all = 1'b0;
    if (start_mgmt) begin
      engine_set = mgmt_set;
      engine_key = mgmt_key;
      kill_key_valid = (mgmt_type == WTS_FDB_JOB_INSERT) || (mgmt_type == WTS_FDB_JOB_DELETE);
      kill_all = (mgmt_type == WTS_FDB_JOB_FLUSH) && (mgmt_set == {WTS_FDB_SET_W{1'b0}});
    end else if (start_age) begin
      engine_set = age_set;
    end
    engine_write = writing;
  end

  // Step the engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= WTS_FDB_ENG_IDLE;
      job_type <= WTS_FDB_JOB_LEARN;
      job_last <= 1'b0;
      age_set <= {WTS_FDB_SET_W{1'b0}};
      shadow_valid <= 1'b0;
    end else begin
      case (state)
        WTS_FDB_ENG_IDLE: begin
          if (idle_start) begin
            state <= WTS_FDB_ENG_DECIDE;
            if (start_mgmt) begin
              job_type <= mgmt_type;
              job_last <= (mgmt_set == LAST_SET);
            end else if (start_age) begin
              job_type <= WTS_FDB_JOB_AGE;
              age_set  <= age_set + 1'b1;
            end else begin
              job_type <= WTS_FDB_JOB_LEARN;
            end
          end
        end
        WTS_FDB_ENG_DECIDE: begin
          if (new_mask != {WTS_FDB_WAYS{1'b0}}) begin
            state <= WTS_FDB_ENG_WRITE;
            shadow_valid <= 1'b1;
          end else begin
            state <= WTS_FDB_ENG_IDLE;
          end
        end
        WTS_FDB_ENG_WRITE: begin
          if (writing) begin
            state <= WTS_FDB_ENG_IDLE;
            shadow_valid <= 1'b0;
          end
        end
        default: begin
          state <= WTS_FDB_ENG_IDLE;
        end
      endcase
    end
  end

  // Keep the key and port of the job
  always @(posedge clk) begin
    if (idle_start) begin
      shadow_set <= engine_set;
      job_key <= engine_key;
      if (start_learn) begin
        job_port <= learn_head_port;
      end
    end
    if (deciding) begin
      shadow_mask <= new_mask;
      shadow_entries <= new_entries;
    end
  end

  // Decide the new set content
  always @(*) begin
    new_entries = match_entries;
    new_mask = {WTS_FDB_WAYS{1'b0}};
    first_free = {WTS_FDB_WAYS{1'b0}};
    first_dynamic = {WTS_FDB_WAYS{1'b0}};
    hit_way = {WTS_FDB_WAY_W{1'b0}};
    target = {WTS_FDB_WAYS{1'b0}};
    target_way = {WTS_FDB_WAY_W{1'b0}};
    removed = {WTS_FDB_TD_COUNT_W{1'b0}};
    decide_fail = 1'b0;
    decide_status = WTS_TBL_OK;
    decide_rdata = {WTS_TBL_DATA_W{1'b0}};
    port_bit = {WTS_MAX_PORTS{1'b0}};
    port_bit[job_port] = 1'b1;

    // Find the hit, the first free and the first dynamic way
    for (way = WTS_FDB_WAYS - 1; way >= 0; way = way - 1) begin
      entry = match_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
      if (match_hit[way]) begin
        hit_way = way[WTS_FDB_WAY_W-1:0];
      end
      if (!entry[WTS_FDB_VALID_LSB]) begin
        first_free = {WTS_FDB_WAYS{1'b0}};
        first_free[way] = 1'b1;
      end
      if (entry[WTS_FDB_VALID_LSB] && !entry[WTS_FDB_STATIC_LSB]) begin
        first_dynamic = {WTS_FDB_WAYS{1'b0}};
        first_dynamic[way] = 1'b1;
      end
    end

    // Build the entry that learning or management installs
    made_entry = {WTS_FDB_ENTRY_W{1'b0}};
    made_entry[WTS_FDB_VALID_LSB] = 1'b1;
    made_entry[WTS_FDB_AGE_LSB] = 1'b1;
    made_entry[WTS_FDB_MAC_LSB+:WTS_FDB_KEY_W] = job_key;
    if (job_type == WTS_FDB_JOB_LEARN) begin
      made_entry[WTS_FDB_PORTS_LSB+:WTS_MAX_PORTS] = port_bit;
    end else begin
      made_entry[WTS_FDB_PORTS_LSB+:WTS_MAX_PORTS] = mgmt_ports;
      made_entry[WTS_FDB_STATIC_LSB] = mgmt_static;
    end

    case (job_type)
      WTS_FDB_JOB_LEARN: begin
        if (any_hit) begin
          if (!match_entry[WTS_FDB_STATIC_LSB] && (!match_entry[WTS_FDB_AGE_LSB] ||
              match_entry[WTS_FDB_PORTS_LSB+:WTS_MAX_PORTS] != port_bit)) begin
            target = match_hit;
          end
        end else if (first_free != {WTS_FDB_WAYS{1'b0}}) begin
          target = first_free;
        end else begin
          decide_fail = 1'b1;
        end
        new_mask = target;
      end
      WTS_FDB_JOB_AGE: begin
        for (way = 0; way < WTS_FDB_WAYS; way = way + 1) begin
          entry = match_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
          if (entry[WTS_FDB_VALID_LSB] && !entry[WTS_FDB_STATIC_LSB]) begin
            new_mask[way] = 1'b1;
            if (entry[WTS_FDB_AGE_LSB]) begin
              entry[WTS_FDB_AGE_LSB] = 1'b0;
            end else begin
              entry = {WTS_FDB_ENTRY_W{1'b0}};
            end
            new_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W] = entry;
          end
        end
      end
      WTS_FDB_JOB_FLUSH: begin
        for (way = 0; way < WTS_FDB_WAYS; way = way + 1) begin
          entry = match_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
          if (entry[WTS_FDB_VALID_LSB] && !entry[WTS_FDB_STATIC_LSB] &&
              (!flush_by_port || (entry[WTS_FDB_PORTS_LSB+:WTS_MAX_PORTS] & mgmt_ports) != 0) &&
              (!flush_by_fid || entry[WTS_FDB_FID_LSB+:WTS_FDB_FID_W] ==
               mgmt_key[WTS_FDB_FID_LSB+:WTS_FDB_FID_W])) begin
            new_mask[way] = 1'b1;
            new_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W] = {WTS_FDB_ENTRY_W{1'b0}};
            removed = removed + 1'b1;
          end
        end
        decide_rdata[WTS_FDB_TD_COUNT_LSB+:WTS_FDB_TD_COUNT_W] = flush_count + removed;
      end
      WTS_FDB_JOB_INSERT: begin
        if (any_hit) begin
          target = match_hit;
        end else if (first_free != {WTS_FDB_WAYS{1'b0}}) begin
          target = first_free;
        end else begin
          target = first_dynamic;
        end
        new_mask = target;
        if (target == {WTS_FDB_WAYS{1'b0}}) begin
          decide_status = WTS_TBL_FULL;
        end
      end
      WTS_FDB_JOB_DELETE: begin
        new_mask = match_hit;
        target   = match_hit;
        if (!any_hit) begin
          decide_status = WTS_TBL_NOT_FOUND;
        end
      end
      WTS_FDB_JOB_LOOKUP: begin
        if (!any_hit) begin
          decide_status = WTS_TBL_NOT_FOUND;
        end
      end
      default: begin
      end
    endcase

    // Write the new entry into the target way
    for (way = 0; way < WTS_FDB_WAYS; way = way + 1) begin
      if (target[way]) begin
        target_way = way[WTS_FDB_WAY_W-1:0];
        if (job_type == WTS_FDB_JOB_DELETE) begin
          new_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W] = {WTS_FDB_ENTRY_W{1'b0}};
        end else begin
          new_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W] = made_entry;
        end
      end
    end

    // Report the entry and its location
    case (job_type)
      WTS_FDB_JOB_INSERT: entry = made_entry;
      WTS_FDB_JOB_READ: entry = match_entries[mgmt_way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
      default: entry = match_entry;
    endcase
    if (job_type == WTS_FDB_JOB_READ) begin
      target_way = mgmt_way;
    end else if (job_type == WTS_FDB_JOB_LOOKUP) begin
      target_way = hit_way;
    end
    if (job_type != WTS_FDB_JOB_FLUSH && decide_status == WTS_TBL_OK) begin
      decide_rdata[WTS_FDB_TD_MAC_LSB+:WTS_FDB_KEY_W] = entry[WTS_FDB_MAC_LSB+:WTS_FDB_KEY_W];
      decide_rdata[WTS_FDB_TD_PORTS_LSB+:WTS_MAX_PORTS] = entry[WTS_FDB_PORTS_LSB+:WTS_MAX_PORTS];
      decide_rdata[WTS_FDB_TD_STATIC_LSB] = entry[WTS_FDB_STATIC_LSB];
      decide_rdata[WTS_FDB_TD_AGE_LSB] = entry[WTS_FDB_AGE_LSB];
      decide_rdata[WTS_FDB_TD_VALID_LSB] = entry[WTS_FDB_VALID_LSB];
      decide_rdata[WTS_FDB_TD_SET_LSB+:WTS_FDB_SET_W] = shadow_set;
      decide_rdata[WTS_FDB_TD_WAY_LSB+:WTS_FDB_WAY_W] = target_way;
    end
  end

  // Answer management once its write has landed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_ack <= 1'b0;
    end else begin
      mgmt_ack <= 1'b0;
      if (deciding && job_is_mgmt && new_mask == {WTS_FDB_WAYS{1'b0}} &&
          (job_type != WTS_FDB_JOB_FLUSH || job_last)) begin
        mgmt_ack <= 1'b1;
      end
      if (writing && job_is_mgmt && (job_type != WTS_FDB_JOB_FLUSH || job_last)) begin
        mgmt_ack <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (deciding && job_is_mgmt) begin
      mgmt_status <= decide_status;
      mgmt_rdata  <= decide_rdata;
    end
  end

  // Pace learn failures out one per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_owed <= {FAIL_W{1'b0}};
    end else begin
      fail_owed <= fail_owed + {{(FAIL_W - 1) {1'b0}}, learn_push_fail} +
          {{(FAIL_W - 1) {1'b0}}, deciding && job_type == WTS_FDB_JOB_LEARN && decide_fail} -
          {{(FAIL_W - 1) {1'b0}}, learn_fail};
    end
  end

  assign learn_fail = (fail_owed != {FAIL_W{1'b0}});

endmodule
