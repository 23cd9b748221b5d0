// Copy admission and occupancy

module wts_bm_admit (
    clk,
    rst_n,
    frer_dec_valid,
    frer_dec,
    lookup_stream,
    lookup_head,
    lookup_cut,
    lookup_cells,
    csr_port_ct_mode,
    csr_port_speed,
    csr_port_max_len,
    csr_port_pcp_map,
    csr_port_sched_tc,
    csr_port_cell_limit,
    csr_port_desc_limit,
    csr_class_cell_limit,
    csr_class_desc_limit,
    csr_class_max_sdu,
    csr_sched_cell_reserve,
    csr_sched_desc_reserve,
    csr_port_rst,
    fi_wr_en,
    fi_wr_addr,
    fi_wr_data,
    commit_valid,
    commit_stream,
    commit_keep,
    commit_ct,
    commit_head,
    commit_mask,
    commit_tc,
    commit_sched,
    commit_untag,
    commit_rtag_strip,
    commit_rtag_insert,
    commit_need,
    commit_pool,
    commit_copies,
    frame_drop_valid,
    frame_drop_port,
    frame_drop_reason,
    frame_drop_next,
    copy_drop_valid,
    copy_drop_mask,
    copy_drop_outcome,
    copy_drop_tc,
    settle_valid,
    settle_mask,
    settle_tc,
    settle_sched,
    settle_cells,
    settle_desc,
    settle_pool,
    settle_pool_cells,
    deq_valid,
    deq_port,
    deq_tc,
    deq_sched,
    deq_cells,
    read_end_valid,
    read_end_port,
    read_end_tc,
    read_end_sched,
    read_end_cells,
    ct_full,
    stored_pending,
    release_valid,
    release_pool,
    port_empty
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer NUM_QUEUES = NUM_PORTS * WTS_NUM_TC;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer CW = WTS_BM_COUNT_W;
  localparam integer FW = WTS_BM_FRAME_CELLS_W;
  localparam integer OW = WTS_BM_OUTCOME_W;
  localparam integer HEADROOM = WTS_BM_HEADROOM_CELLS * NUM_STREAMS;
  localparam [CW-1:0] ALL_CELLS = NUM_CELLS[CW-1:0];
  localparam [CW-1:0] ALL_DESCS = NUM_CELLS[CW-1:0];
  localparam [CW-1:0] POOL_CELLS = ALL_CELLS - HEADROOM[CW-1:0];
  localparam [CW-1:0] ONE = {{(CW - 1) {1'b0}}, 1'b1};
  localparam integer STREAM_IDX_W = $clog2(NUM_STREAMS);

  input wire clk;
  input wire rst_n;
  input wire frer_dec_valid;
  input wire [WTS_DEC_W-1:0] frer_dec;
  output wire [WTS_STREAM_W-1:0] lookup_stream;
  input wire [CELL_W-1:0] lookup_head;
  input wire lookup_cut;
  input wire [FW-1:0] lookup_cells;
  input wire [NUM_PORTS-1:0] csr_port_ct_mode;
  input wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  input wire [NUM_PORTS * WTS_LEN_W-1:0] csr_port_max_len;
  input wire [NUM_PORTS * 24-1:0] csr_port_pcp_map;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_sched_tc;
  input wire [NUM_PORTS * CW-1:0] csr_port_cell_limit;
  input wire [NUM_PORTS * CW-1:0] csr_port_desc_limit;
  input wire [NUM_QUEUES * CW-1:0] csr_class_cell_limit;
  input wire [NUM_QUEUES * CW-1:0] csr_class_desc_limit;
  input wire [NUM_QUEUES * WTS_LEN_W-1:0] csr_class_max_sdu;
  input wire [CW-1:0] csr_sched_cell_reserve;
  input wire [CW-1:0] csr_sched_desc_reserve;
  input wire [NUM_PORTS-1:0] csr_port_rst;
  output wire fi_wr_en;
  output wire [CELL_W-1:0] fi_wr_addr;
  output wire [WTS_FI_W-1:0] fi_wr_data;
  output wire commit_valid;
  output wire [WTS_STREAM_W-1:0] commit_stream;
  output wire commit_keep;
  output wire commit_ct;
  output wire [CELL_W-1:0] commit_head;
  output wire [NUM_PORTS-1:0] commit_mask;
  output wire [NUM_PORTS * WTS_TC_W-1:0] commit_tc;
  output wire [NUM_PORTS-1:0] commit_sched;
  output wire [NUM_PORTS-1:0] commit_untag;
  output wire [NUM_PORTS-1:0] commit_rtag_strip;
  output wire [NUM_PORTS-1:0] commit_rtag_insert;
  output wire [FW-1:0] commit_need;
  output wire commit_pool;
  output wire [WTS_BM_COPIES_W-1:0] commit_copies;
  output wire frame_drop_valid;
  output wire [WTS_PORT_W-1:0] frame_drop_port;
  output wire [WTS_REASON_W-1:0] frame_drop_reason;
  output wire frame_drop_next;
  output wire copy_drop_valid;
  output wire [NUM_PORTS-1:0] copy_drop_mask;
  output wire [NUM_PORTS * OW-1:0] copy_drop_outcome;
  output wire [NUM_PORTS * WTS_TC_W-1:0] copy_drop_tc;
  input wire settle_valid;
  input wire [NUM_PORTS-1:0] settle_mask;
  input wire [NUM_PORTS * WTS_TC_W-1:0] settle_tc;
  input wire [NUM_PORTS-1:0] settle_sched;
  input wire [FW-1:0] settle_cells;
  input wire settle_desc;
  input wire settle_pool;
  input wire [FW-1:0] settle_pool_cells;
  input wire deq_valid;
  input wire [WTS_PORT_W-1:0] deq_port;
  input wire [WTS_TC_W-1:0] deq_tc;
  input wire deq_sched;
  input wire [FW-1:0] deq_cells;
  input wire read_end_valid;
  input wire [WTS_PORT_W-1:0] read_end_port;
  input wire [WTS_TC_W-1:0] read_end_tc;
  input wire read_end_sched;
  input wire [FW-1:0] read_end_cells;
  input wire ct_full;
  input wire [NUM_STREAMS-1:0] stored_pending;
  input wire release_valid;
  input wire release_pool;
  output wire [NUM_PORTS-1:0] port_empty;

  // Occupancy
  reg [CW-1:0] queue_cells[0:NUM_QUEUES-1];
  reg [CW-1:0] queue_descs[0:NUM_QUEUES-1];
  reg [CW-1:0] port_cells[0:NUM_PORTS-1];
  reg [CW-1:0] port_descs[0:NUM_PORTS-1];
  reg [CW-1:0] pool_sched_cells;
  reg [CW-1:0] pool_bulk_cells;
  reg [CW-1:0] pool_sched_descs;
  reg [CW-1:0] pool_bulk_descs;

  integer p;

  // Decode the decision
  wire [WTS_STREAM_W-1:0] dec_stream = frer_dec[WTS_DEC_STREAM_LSB+:WTS_STREAM_W];
  wire [WTS_PORT_W-1:0] dec_port = dec_stream[WTS_STREAM_W-1:1];
  wire [WTS_PCP_W-1:0] dec_prio = frer_dec[WTS_DEC_PRIO_LSB+:WTS_PCP_W];
  wire [WTS_LEN_W-1:0] dec_max_len = csr_port_max_len[dec_port*WTS_LEN_W+:WTS_LEN_W];
  wire [WTS_LEN_W:0] dec_ct_sdu = {1'b0, dec_max_len} - WTS_FCS_BYTES[WTS_LEN_W:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WTS_LEN_W:0] dec_max_round = {1'b0, dec_max_len} + {{(WTS_LEN_W - WTS_BM_CELL_SHIFT + 1) {1'b0}}, {WTS_BM_CELL_SHIFT{1'b1}}};

  /* verilator lint_on UNUSEDSIGNAL */

  assign lookup_stream = dec_stream;

  // Reserve at least one cell more than the frame already holds. Up to one
  // more cell can be taken before the commit caps the frame, and the frame
  // holds more than PORT_MAX_LEN allows only if the register was lowered.
  wire [FW-1:0] dec_need_len = dec_max_round[WTS_LEN_W:WTS_BM_CELL_SHIFT];
  wire [FW-1:0] dec_need_held = lookup_cells + {{(FW - 1) {1'b0}}, 1'b1};
  wire [FW-1:0] dec_need = (dec_need_held > dec_need_len) ? dec_need_held : dec_need_len;

  reg [NUM_PORTS*WTS_TC_W-1:0] dec_tc;
  reg [NUM_PORTS-1:0] dec_sched;

  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      dec_tc[p*WTS_TC_W+:WTS_TC_W] = csr_port_pcp_map[p*24+dec_prio*WTS_TC_W+:WTS_TC_W];
      dec_sched[p] = csr_port_sched_tc[p*WTS_NUM_TC+{29'd0, dec_tc[p*WTS_TC_W+:WTS_TC_W]}];
    end
  end

  // Stage 1 registers
  reg s1_valid;
  reg [WTS_STREAM_W-1:0] s1_stream;
  reg s1_drop;
  reg [WTS_REASON_W-1:0] s1_reason;
  reg s1_cut;
  reg [CELL_W-1:0] s1_head;
  reg [NUM_PORTS-1:0] s1_dest;
  reg [NUM_PORTS-1:0] s1_flush;
  reg [NUM_PORTS*WTS_TC_W-1:0] s1_tc;
  reg [NUM_PORTS-1:0] s1_sched;
  reg [NUM_PORTS-1:0] s1_untag;
  reg [NUM_PORTS-1:0] s1_rtag_strip;
  reg [NUM_PORTS-1:0] s1_rtag_insert;
  reg [FW-1:0] s1_need;
  reg [WTS_FI_W-1:0] s1_fi;
  reg s1_ct_ok;
  reg [WTS_SPEED_W-1:0] s1_speed;
  reg [WTS_LEN_W-1:0] s1_ct_sdu;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= frer_dec_valid;
    end
  end

  always @(posedge clk) begin
    if (frer_dec_valid) begin
      s1_stream <= dec_stream;
      s1_drop <= frer_dec[WTS_DEC_DROP_LSB];
      s1_reason <= frer_dec[WTS_DEC_REASON_LSB+:WTS_REASON_W];
      s1_cut <= lookup_cut;
      s1_head <= lookup_head;
      s1_dest <= frer_dec[WTS_DEC_DEST_LSB+:NUM_PORTS];
      s1_flush <= csr_port_rst;
      s1_tc <= dec_tc;
      s1_sched <= dec_sched;
      s1_untag <= frer_dec[WTS_DEC_UNTAG_LSB+:NUM_PORTS];
      s1_rtag_strip <= frer_dec[WTS_DEC_RTAG_STRIP_LSB+:NUM_PORTS];
      s1_rtag_insert <= frer_dec[WTS_DEC_RTAG_INSERT_LSB+:NUM_PORTS];
      s1_need <= dec_need;
      s1_fi <= frer_dec[WTS_DEC_FI_LSB+:WTS_FI_W];
      s1_ct_ok <= frer_dec[WTS_DEC_CT_OK_LSB] && (dec_stream[0] == WTS_STREAM_EXPRESS[0]);
      s1_speed <= csr_port_speed[dec_port*WTS_SPEED_W+:WTS_SPEED_W];
      s1_ct_sdu <= dec_ct_sdu[WTS_LEN_W] ? {WTS_LEN_W{1'b0}} : dec_ct_sdu[WTS_LEN_W-1:0];
    end
  end

  // Store the frame info at the head cell
  assign fi_wr_en   = s1_valid && !s1_drop && !s1_cut;
  assign fi_wr_addr = s1_head;
  assign fi_wr_data = s1_fi;

  // Check queue and port limits per copy
  wire s1_live = !s1_drop && !s1_cut;
  wire [CW-1:0] s1_need_wide = {{(CW - FW) {1'b0}}, s1_need};
  reg [NUM_PORTS*OW-1:0] s1_outcome;
  reg [CW-1:0] check_queue_cells;
  reg [CW-1:0] check_queue_descs;
  reg [CW-1:0] check_class_cell_limit;
  reg [CW-1:0] check_class_desc_limit;
  reg [CW-1:0] check_port_cell_limit;
  reg [CW-1:0] check_port_desc_limit;
  reg check_cells_ok;
  reg check_descs_ok;
  integer check_queue;

  always @(*) begin
    s1_outcome = {NUM_PORTS * OW{1'b0}};
    check_queue_cells = {CW{1'b0}};
    check_queue_descs = {CW{1'b0}};
    check_class_cell_limit = {CW{1'b0}};
    check_class_desc_limit = {CW{1'b0}};
    check_port_cell_limit = {CW{1'b0}};
    check_port_desc_limit = {CW{1'b0}};
    check_cells_ok = 1'b0;
    check_descs_ok = 1'b0;
    check_queue = 0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      check_queue = p * WTS_NUM_TC + {29'd0, s1_tc[p*WTS_TC_W+:WTS_TC_W]};
      check_queue_cells = queue_cells[check_queue];
      check_queue_descs = queue_descs[check_queue];
      check_class_cell_limit = csr_class_cell_limit[check_queue*CW+:CW];
      check_class_desc_limit = csr_class_desc_limit[check_queue*CW+:CW];
      check_port_cell_limit = csr_port_cell_limit[p*CW+:CW];
      check_port_desc_limit = csr_port_desc_limit[p*CW+:CW];
      check_cells_ok = (check_class_cell_limit == {CW{1'b0}} ||
                        check_queue_cells + s1_need_wide <= check_class_cell_limit) &&
          (check_port_cell_limit == {CW{1'b0}} ||
           port_cells[p] + s1_need_wide <= check_port_cell_limit);
      check_descs_ok = (check_class_desc_limit == {CW{1'b0}} ||
                        check_queue_descs + ONE <= check_class_desc_limit) &&
          (check_port_desc_limit == {CW{1'b0}} || port_descs[p] + ONE <= check_port_desc_limit);
      if (s1_flush[p]) begin
        s1_outcome[p*OW+:OW] = WTS_BM_OUTCOME_FLUSH;
      end else if (!check_cells_ok) begin
        s1_outcome[p*OW+:OW] = WTS_BM_OUTCOME_CELLS;
      end else if (!check_descs_ok) begin
        s1_outcome[p*OW+:OW] = WTS_BM_OUTCOME_DESC;
      end else begin
        s1_outcome[p*OW+:OW] = WTS_BM_OUTCOME_ADMIT;
      end
    end
  end

  // Check the cut-through rule on every destination
  reg [NUM_PORTS-1:0] s1_ct_port;
  reg [WTS_LEN_W-1:0] ct_class_sdu;
  integer ct_queue;

  always @(*) begin
    s1_ct_port = {NUM_PORTS{1'b1}};
    ct_class_sdu = {WTS_LEN_W{1'b0}};
    ct_queue = 0;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      ct_queue = p * WTS_NUM_TC + {29'd0, s1_tc[p*WTS_TC_W+:WTS_TC_W]};
      ct_class_sdu = csr_class_max_sdu[ct_queue*WTS_LEN_W+:WTS_LEN_W];
      s1_ct_port[p] = !s1_dest[p] || (csr_port_ct_mode[p] &&
          (csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] <= s1_speed) &&
          (ct_class_sdu == {WTS_LEN_W{1'b0}} || ct_class_sdu >= s1_ct_sdu));
    end
  end

  // Stage 2 registers
  reg s2_valid;
  reg [WTS_STREAM_W-1:0] s2_stream;
  reg s2_drop;
  reg [WTS_REASON_W-1:0] s2_reason;
  reg s2_cut;
  reg [CELL_W-1:0] s2_head;
  reg [NUM_PORTS-1:0] s2_dest;
  reg [NUM_PORTS*OW-1:0] s2_outcome;
  reg [NUM_PORTS*WTS_TC_W-1:0] s2_tc;
  reg [NUM_PORTS-1:0] s2_sched;
  reg [NUM_PORTS-1:0] s2_untag;
  reg [NUM_PORTS-1:0] s2_rtag_strip;
  reg [NUM_PORTS-1:0] s2_rtag_insert;
  reg [FW-1:0] s2_need;
  reg [CW-1:0] s2_bulk_cell_room;
  reg [CW-1:0] s2_bulk_desc_room;
  reg s2_ct;

  // Bulk pools end below the reserves
  wire [CW:0] bulk_cell_room = {1'b0, POOL_CELLS} - {1'b0, csr_sched_cell_reserve};
  wire [CW:0] bulk_desc_room = {1'b0, ALL_DESCS} - {1'b0, csr_sched_desc_reserve};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_stream <= s1_stream;
      s2_drop <= s1_drop;
      s2_reason <= s1_reason;
      s2_cut <= s1_cut;
      s2_head <= s1_head;
      s2_dest <= s1_live ? s1_dest : {NUM_PORTS{1'b0}};
      s2_outcome <= s1_outcome;
      s2_tc <= s1_tc;
      s2_sched <= s1_sched;
      s2_untag <= s1_untag;
      s2_rtag_strip <= s1_rtag_strip;
      s2_rtag_insert <= s1_rtag_insert;
      s2_need <= s1_need;
      s2_ct <= s1_live && s1_ct_ok && (&s1_ct_port);
      s2_bulk_cell_room <= bulk_cell_room[CW] ? {CW{1'b0}} : bulk_cell_room[CW-1:0];
      s2_bulk_desc_room <= bulk_desc_room[CW] ? {CW{1'b0}} : bulk_desc_room[CW-1:0];
    end
  end

  // Count set bits
  function [WTS_BM_COPIES_W-1:0] count_ones;
    input [NUM_PORTS-1:0] mask;
    integer i;
    begin
      count_ones = {WTS_BM_COPIES_W{1'b0}};
      for (i = 0; i < NUM_PORTS; i = i + 1) begin
        count_ones = count_ones + {{(WTS_BM_COPIES_W - 1) {1'b0}}, mask[i]};
      end
    end
  endfunction

  // Check the shared and reserved pools
  reg [NUM_PORTS-1:0] s2_candidate;
  always @(*) begin
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      s2_candidate[p] = s2_dest[p] && (s2_outcome[p*OW+:OW] == WTS_BM_OUTCOME_ADMIT);
    end
  end

  wire [NUM_PORTS-1:0] s2_bulk_candidate = s2_candidate & ~s2_sched;
  wire [NUM_PORTS-1:0] s2_sched_candidate = s2_candidate & s2_sched;
  wire [CW-1:0] s2_bulk_count = {{(CW - WTS_BM_COPIES_W) {1'b0}}, count_ones(s2_bulk_candidate)};
  wire [CW-1:0] s2_sched_count = {{(CW - WTS_BM_COPIES_W) {1'b0}}, count_ones(s2_sched_candidate)};
  // Bulk stays below its own limit and, like scheduled traffic, within the
  // whole pool, so the reserve is only ever taken by scheduled copies
  wire s2_bulk_desc_total_ok =
      {1'b0, pool_sched_descs} + {1'b0, pool_bulk_descs} + {1'b0, s2_bulk_count} <= {1'b0, ALL_DESCS};
  wire s2_bulk_desc_ok = (pool_bulk_descs + s2_bulk_count <= s2_bulk_desc_room) &&
      s2_bulk_desc_total_ok;
  // Check the scheduled copies with and without the bulk ones in parallel,
  // to keep the bulk check off the path into the commit.
  wire s2_sched_desc_with_bulk_ok =
      {1'b0, pool_sched_descs} + {1'b0, pool_bulk_descs} + {1'b0, s2_bulk_count} + {1'b0, s2_sched_count}
      <= {1'b0, ALL_DESCS};
  wire s2_sched_desc_alone_ok =
      {1'b0, pool_sched_descs} + {1'b0, pool_bulk_descs} + {1'b0, s2_sched_count} <= {1'b0, ALL_DESCS};
  wire s2_sched_desc_ok = s2_bulk_desc_ok ? s2_sched_desc_with_bulk_ok : s2_sched_desc_alone_ok;
  wire [NUM_PORTS-1:0] s2_desc_admit = (s2_bulk_desc_ok ? s2_bulk_candidate : {NUM_PORTS{1'b0}}) |
      (s2_sched_desc_ok ? s2_sched_candidate : {NUM_PORTS{1'b0}});
  wire s2_pool = |(s2_desc_admit & s2_sched);
  wire [CW-1:0] s2_need_wide = {{(CW - FW) {1'b0}}, s2_need};
  wire s2_sched_cell_ok =
      {1'b0, pool_sched_cells} + {1'b0, pool_bulk_cells} + {1'b0, s2_need_wide} <= {1'b0, POOL_CELLS};
  wire s2_bulk_cell_ok = (pool_bulk_cells + s2_need_wide <= s2_bulk_cell_room) && s2_sched_cell_ok;
  wire s2_cell_ok = s2_pool ? s2_sched_cell_ok : s2_bulk_cell_ok;
  wire [NUM_PORTS-1:0] s2_admit = s2_cell_ok ? s2_desc_admit : {NUM_PORTS{1'b0}};
  wire s2_keep = |s2_admit;

  // Take the admitted counts from the candidate counts, not a second count
  wire [CW-1:0] s2_admit_sched = (s2_cell_ok && s2_sched_desc_ok) ? s2_sched_count : {CW{1'b0}};
  wire [CW-1:0] s2_admit_bulk = (s2_cell_ok && s2_bulk_desc_ok) ? s2_bulk_count : {CW{1'b0}};

  // Final outcome per copy
  reg [NUM_PORTS*OW-1:0] s2_final;
  always @(*) begin
    s2_final = s2_outcome;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (s2_candidate[p] && !s2_desc_admit[p]) begin
        s2_final[p*OW+:OW] = WTS_BM_OUTCOME_DESC;
      end else if (s2_desc_admit[p] && !s2_cell_ok) begin
        s2_final[p*OW+:OW] = WTS_BM_OUTCOME_CELLS;
      end
    end
  end

  assign commit_valid = s2_valid;
  assign commit_stream = s2_stream;
  assign commit_keep = s2_keep;
  assign commit_ct = s2_ct && s2_keep && !ct_full && !stored_pending[s2_stream[STREAM_IDX_W-1:0]];
  assign commit_head = s2_head;
  assign commit_mask = s2_admit;
  assign commit_tc = s2_tc;
  assign commit_sched = s2_sched;
  assign commit_untag = s2_untag;
  assign commit_rtag_strip = s2_rtag_strip;
  assign commit_rtag_insert = s2_rtag_insert;
  assign commit_need = s2_need;
  assign commit_pool = s2_pool;
  // Count the retirement of a cut-through frame as one more copy
  assign commit_copies = s2_admit_sched[WTS_BM_COPIES_W-1:0] + s2_admit_bulk[WTS_BM_COPIES_W-1:0] +
      {{(WTS_BM_COPIES_W - 1) {1'b0}}, commit_ct};

  // Drop events of the decision
  assign frame_drop_valid = s2_valid && (s2_drop || s2_cut);
  assign frame_drop_port = s2_stream[WTS_STREAM_W-1:1];
  assign frame_drop_reason = s2_drop ? s2_reason : WTS_DROP_BUFFER_FULL;
  assign frame_drop_next = s1_valid && !s1_live;
  assign copy_drop_valid = s2_valid && (|(s2_dest & ~s2_admit));
  assign copy_drop_mask = s2_dest & ~s2_admit;
  assign copy_drop_outcome = s2_final;
  assign copy_drop_tc = s2_tc;

  // Update queue and port occupancy
  wire [CW-1:0] settle_cells_wide = {{(CW - FW) {1'b0}}, settle_cells};
  wire [CW-1:0] settle_pool_wide = {{(CW - FW) {1'b0}}, settle_pool_cells};
  wire [CW-1:0] deq_cells_wide = {{(CW - FW) {1'b0}}, deq_cells};
  wire [CW-1:0] read_end_cells_wide = {{(CW - FW) {1'b0}}, read_end_cells};
  wire [CW-1:0] settle_sched_descs = {
    {(CW - WTS_BM_COPIES_W) {1'b0}}, count_ones(settle_mask & settle_sched)
  };
  wire [CW-1:0] settle_bulk_descs = {
    {(CW - WTS_BM_COPIES_W) {1'b0}}, count_ones(settle_mask & ~settle_sched)
  };
  genvar g;

  generate
    for (g = 0; g < NUM_QUEUES; g = g + 1) begin : g_queue
      localparam integer QP = g / WTS_NUM_TC;
      localparam integer QTC_INDEX = g % WTS_NUM_TC;
      localparam [WTS_TC_W-1:0] QTC = QTC_INDEX[WTS_TC_W-1:0];
      localparam [WTS_PORT_W-1:0] QPORT = QP[WTS_PORT_W-1:0];
      wire queue_admit = s2_valid && s2_admit[QP] && (s2_tc[QP*WTS_TC_W+:WTS_TC_W] == QTC);
      wire queue_settle = settle_valid && settle_mask[QP] &&
          (settle_tc[QP*WTS_TC_W+:WTS_TC_W] == QTC);
      wire queue_deq = deq_valid && (deq_port == QPORT) && (deq_tc == QTC);
      wire queue_read_end = read_end_valid && (read_end_port == QPORT) && (read_end_tc == QTC);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_cells[g] <= {CW{1'b0}};
          queue_descs[g] <= {CW{1'b0}};
        end else begin
          queue_cells[g] <= queue_cells[g] + (queue_admit ? s2_need_wide : {CW{1'b0}}) -
              (queue_settle ? settle_cells_wide : {CW{1'b0}}) -
              (queue_deq ? deq_cells_wide : {CW{1'b0}}) -
              (queue_read_end ? read_end_cells_wide : {CW{1'b0}});
          queue_descs[g] <= queue_descs[g] + (queue_admit ? ONE : {CW{1'b0}}) -
              ((queue_settle && settle_desc) ? ONE : {CW{1'b0}}) -
              (queue_deq ? ONE : {CW{1'b0}}) - (queue_read_end ? ONE : {CW{1'b0}});
        end
      end
    end

    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_port
      localparam [WTS_PORT_W-1:0] PORT = g[WTS_PORT_W-1:0];
      wire port_admit = s2_valid && s2_admit[g];
      wire port_settle = settle_valid && settle_mask[g];
      wire port_deq = deq_valid && (deq_port == PORT);
      wire port_read_end = read_end_valid && (read_end_port == PORT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_cells[g] <= {CW{1'b0}};
          port_descs[g] <= {CW{1'b0}};
        end else begin
          port_cells[g] <= port_cells[g] + (port_admit ? s2_need_wide : {CW{1'b0}}) -
              (port_settle ? settle_cells_wide : {CW{1'b0}}) -
              (port_deq ? deq_cells_wide : {CW{1'b0}}) -
              (port_read_end ? read_end_cells_wide : {CW{1'b0}});
          port_descs[g] <= port_descs[g] + (port_admit ? ONE : {CW{1'b0}}) -
              ((port_settle && settle_desc) ? ONE : {CW{1'b0}}) -
              (port_deq ? ONE : {CW{1'b0}}) - (port_read_end ? ONE : {CW{1'b0}});
        end
      end

      assign port_empty[g] = (port_descs[g] == {CW{1'b0}});
    end
  endgenerate

  // Update the pools
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_sched_cells <= {CW{1'b0}};
      pool_bulk_cells  <= {CW{1'b0}};
      pool_sched_descs <= {CW{1'b0}};
      pool_bulk_descs  <= {CW{1'b0}};
    end else begin
      pool_sched_cells <= pool_sched_cells +
          ((s2_valid && s2_keep && s2_pool) ? s2_need_wide : {CW{1'b0}}) -
          ((settle_valid && settle_pool) ? settle_pool_wide : {CW{1'b0}}) -
          ((release_valid && release_pool) ? ONE : {CW{1'b0}});
      pool_bulk_cells <= pool_bulk_cells +
          ((s2_valid && s2_keep && !s2_pool) ? s2_need_wide : {CW{1'b0}}) -
          ((settle_valid && !settle_pool) ? settle_pool_wide : {CW{1'b0}}) -
          ((release_valid && !release_pool) ? ONE : {CW{1'b0}});
      pool_sched_descs <= pool_sched_descs + (s2_valid ? s2_admit_sched : {CW{1'b0}}) -
          ((settle_valid && settle_desc) ? settle_sched_descs : {CW{1'b0}}) -
          ((deq_valid && deq_sched) ? ONE : {CW{1'b0}}) -
          ((read_end_valid && read_end_sched) ? ONE : {CW{1'b0}});
      pool_bulk_descs <= pool_bulk_descs + (s2_valid ? s2_admit_bulk : {CW{1'b0}}) -
          ((settle_valid && settle_desc) ? settle_bulk_descs : {CW{1'b0}}) -
          ((deq_valid && !deq_sched) ? ONE : {CW{1'b0}}) -
          ((read_end_valid && !read_end_sched) ? ONE : {CW{1'b0}});
    end
  end

endmodule
