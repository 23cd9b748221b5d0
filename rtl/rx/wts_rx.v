// rx unit

module wts_rx (
    clk,
    rst_n,
    rx_e_tvalid,
    rx_e_tready,
    rx_e_tdata,
    rx_e_tkeep,
    rx_e_tlast,
    rx_e_tuser,
    rx_e_sof,
    rx_e_sof_offset,
    rx_p_tvalid,
    rx_p_tready,
    rx_p_tdata,
    rx_p_tkeep,
    rx_p_tlast,
    rx_p_tuser,
    rx_p_sof,
    rx_p_sof_offset,
    ptp_time,
    ptp_resid,
    ptp_addend,
    csr_init_done,
    csr_tbl_slot_req,
    csr_port_rx_en,
    csr_port_rst,
    csr_port_max_len,
    csr_port_rx_latency,
    rx_beat_valid,
    rx_beat,
    rx_hdr_valid,
    rx_hdr,
    rx_end_valid,
    rx_end,
    rx_slot_first,
    rx_stat_valid,
    rx_stat
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_rx.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] rx_e_tvalid;
  output wire [NUM_PORTS-1:0] rx_e_tready;
  input wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] rx_e_tdata;
  input wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] rx_e_tkeep;
  input wire [NUM_PORTS-1:0] rx_e_tlast;
  input wire [NUM_PORTS-1:0] rx_e_tuser;
  input wire [NUM_PORTS-1:0] rx_e_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] rx_e_sof_offset;
  input wire [NUM_PORTS-1:0] rx_p_tvalid;
  output wire [NUM_PORTS-1:0] rx_p_tready;
  input wire [NUM_PORTS * WTS_WORD_DATA_W-1:0] rx_p_tdata;
  input wire [NUM_PORTS * WTS_WORD_KEEP_W-1:0] rx_p_tkeep;
  input wire [NUM_PORTS-1:0] rx_p_tlast;
  input wire [NUM_PORTS-1:0] rx_p_tuser;
  input wire [NUM_PORTS-1:0] rx_p_sof;
  input wire [NUM_PORTS * WTS_SUBCYCLE_W-1:0] rx_p_sof_offset;
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_RESID_W-1:0] ptp_resid;
  input wire [WTS_ADDEND_W-1:0] ptp_addend;
  input wire csr_init_done;
  input wire csr_tbl_slot_req;
  input wire [NUM_PORTS-1:0] csr_port_rx_en;
  input wire [NUM_PORTS-1:0] csr_port_rst;
  input wire [NUM_PORTS * WTS_LEN_W-1:0] csr_port_max_len;
  input wire [NUM_PORTS * 32-1:0] csr_port_rx_latency;
  output wire rx_beat_valid;
  output wire [WTS_BEAT_W-1:0] rx_beat;
  output wire rx_hdr_valid;
  output wire [WTS_HDR_W-1:0] rx_hdr;
  output wire rx_end_valid;
  output wire [WTS_END_W-1:0] rx_end;
  output wire rx_slot_first;
  output wire rx_stat_valid;
  output wire [WTS_RXS_W-1:0] rx_stat;

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer STREAM_INDEX_W = $clog2(NUM_STREAMS);
  localparam integer BEAT_ADDR_W = STREAM_INDEX_W + WTS_RX_BEAT_SLOT_W;
  localparam integer HDR_ADDR_W = STREAM_INDEX_W + WTS_RX_HDR_ROW_W;
  localparam integer STAMP_ADDR_W = STREAM_INDEX_W + WTS_RX_HDR_SLOT_W;
  localparam integer PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer TAG_W = STREAM_INDEX_W + WTS_RX_HDR_SLOT_W;
  localparam [WTS_LEN_W-1:0] LEN_MIN = WTS_MIN_FRAME[WTS_LEN_W-1:0];
  localparam [WTS_LEN_W-1:0] LEN_LIMIT = WTS_MAX_FRAME_LIMIT[WTS_LEN_W-1:0];

  // Port controls
  reg [NUM_PORTS-1:0] rx_tready_q;
  reg [NUM_PORTS-1:0] rx_port_reset_q;
  reg [NUM_PORTS-1:0] rx_port_enable_q;
  reg [NUM_PORTS*WTS_LEN_W-1:0] rx_max_len_q;
  reg [NUM_PORTS*32-1:0] rx_latency_q;
  integer p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_tready_q <= {NUM_PORTS{1'b0}};
      rx_port_reset_q <= {NUM_PORTS{1'b1}};
      rx_port_enable_q <= {NUM_PORTS{1'b0}};
    end else begin
      rx_tready_q <= {NUM_PORTS{csr_init_done}} & ~csr_port_rst;
      rx_port_reset_q <= csr_port_rst;
      rx_port_enable_q <= csr_port_rx_en;
    end
  end

  // Clamp the length limit into the supported range
  always @(posedge clk) begin
    rx_latency_q <= csr_port_rx_latency;
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      if (csr_port_max_len[p*WTS_LEN_W+:WTS_LEN_W] < LEN_MIN) begin
        rx_max_len_q[p*WTS_LEN_W+:WTS_LEN_W] <= LEN_MIN;
      end else if (csr_port_max_len[p*WTS_LEN_W+:WTS_LEN_W] > LEN_LIMIT) begin
        rx_max_len_q[p*WTS_LEN_W+:WTS_LEN_W] <= LEN_LIMIT;
      end else begin
        rx_max_len_q[p*WTS_LEN_W+:WTS_LEN_W] <= csr_port_max_len[p*WTS_LEN_W+:WTS_LEN_W];
      end
    end
  end

  // Drop tready in the first cycle of a per-port reset, so no word is taken
  // while the port is in reset
  wire [NUM_PORTS-1:0] rx_tready = rx_tready_q & ~csr_port_rst;

  assign rx_e_tready = rx_tready;
  assign rx_p_tready = rx_tready;

  // Keep the time values of the last cycles in a ring
  reg [WTS_RX_RING_W-1:0] ring_wr;
  reg [WTS_RX_RING_W-1:0] ring_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr   <= {WTS_RX_RING_W{1'b0}};
      ring_last <= {WTS_RX_RING_W{1'b0}};
    end else begin
      ring_wr   <= ring_wr + 1'b1;
      ring_last <= ring_wr;
    end
  end

  // Stream front ends
  wire [NUM_STREAMS-1:0] beat_pop;
  wire [NUM_STREAMS-1:0] hdr_pop;
  wire [NUM_STREAMS-1:0] end_pop;
  wire [NUM_STREAMS-1:0] stat_pop;
  wire [NUM_STREAMS-1:0] wr_grant;
  wire [NUM_STREAMS-1:0] beat_req;
  wire [NUM_STREAMS-1:0] beat_backlog;
  wire [NUM_STREAMS-1:0] beat_head_first;
  wire [NUM_STREAMS*WTS_RX_BEAT_SLOT_W-1:0] beat_head_slot;
  wire [NUM_STREAMS-1:0] beat_head_held;
  wire [NUM_STREAMS*WTS_BEAT_W-1:0] beat_held;
  wire [NUM_STREAMS-1:0] wr_req;
  wire [NUM_STREAMS-1:0] wr_urgent;
  wire [NUM_STREAMS*WTS_BEAT_W-1:0] wr_beat;
  wire [NUM_STREAMS*WTS_RX_BEAT_SLOT_W-1:0] wr_slot;
  wire [NUM_STREAMS-1:0] wr_hdr;
  wire [NUM_STREAMS*WTS_RX_HDR_ROW_W-1:0] wr_hdr_row;
  wire [NUM_STREAMS-1:0] stamp_req;
  wire [NUM_STREAMS*WTS_RX_RING_W-1:0] stamp_req_ring;
  wire [NUM_STREAMS*WTS_SUBCYCLE_W-1:0] stamp_req_offset;
  wire [NUM_STREAMS*WTS_RX_HDR_SLOT_W-1:0] stamp_req_slot;
  wire [NUM_STREAMS-1:0] stamp_grant;
  wire [NUM_STREAMS-1:0] stamp_done;
  wire [WTS_RX_HDR_SLOT_W-1:0] stamp_done_slot;
  wire [NUM_STREAMS-1:0] hdr_ready;
  wire [NUM_STREAMS-1:0] end_owed;
  wire [NUM_STREAMS*WTS_RX_HDR_SLOT_W-1:0] hdr_slot;
  wire [NUM_STREAMS-1:0] hdr_beat0_held;
  wire [NUM_STREAMS*WTS_BEAT_DATA_W-1:0] hdr_beat0;
  wire [NUM_STREAMS-1:0] hdr_beat1_held;
  wire [NUM_STREAMS*WTS_BEAT_DATA_W-1:0] hdr_beat1;
  wire [NUM_STREAMS-1:0] end_req;
  wire [NUM_STREAMS*WTS_LEN_W-1:0] end_len;
  wire [NUM_STREAMS*WTS_RX_FLAG_W-1:0] end_flags;
  wire [NUM_STREAMS-1:0] stat_req;
  wire [NUM_STREAMS*WTS_RX_SREC_W-1:0] stat_rec;

  genvar s;
  generate
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin : g_stream
      localparam integer PORT = s / 2;
      wire preemptable = (s % 2) == 1;
      wire mac_valid = preemptable ? rx_p_tvalid[PORT] && rx_tready[PORT]
          : rx_e_tvalid[PORT] && rx_tready[PORT];

      wts_rx_stream u_stream (
          .clk(clk),
          .rst_n(rst_n),
          .mac_valid(mac_valid),
          .mac_data(preemptable ? rx_p_tdata[PORT*WTS_WORD_DATA_W+:WTS_WORD_DATA_W]
              : rx_e_tdata[PORT*WTS_WORD_DATA_W+:WTS_WORD_DATA_W]),
          .mac_keep(preemptable ? rx_p_tkeep[PORT*WTS_WORD_KEEP_W+:WTS_WORD_KEEP_W]
              : rx_e_tkeep[PORT*WTS_WORD_KEEP_W+:WTS_WORD_KEEP_W]),
          .mac_last(preemptable ? rx_p_tlast[PORT] : rx_e_tlast[PORT]),
          .mac_user(preemptable ? rx_p_tuser[PORT] : rx_e_tuser[PORT]),
          .mac_sof(preemptable ? rx_p_sof[PORT] : rx_e_sof[PORT]),
          .mac_sof_offset(preemptable ? rx_p_sof_offset[PORT*WTS_SUBCYCLE_W+:WTS_SUBCYCLE_W]
              : rx_e_sof_offset[PORT*WTS_SUBCYCLE_W+:WTS_SUBCYCLE_W]),
          .port_enable(rx_port_enable_q[PORT]),
          .port_reset(rx_port_reset_q[PORT]),
          .max_len(rx_max_len_q[PORT*WTS_LEN_W+:WTS_LEN_W]),
          .stamp_ring_now(ring_last),
          .stamp_grant(stamp_grant[s]),
          .stamp_done(stamp_done[s]),
          .stamp_done_slot(stamp_done_slot),
          .beat_pop(beat_pop[s]),
          .hdr_pop(hdr_pop[s]),
          .end_pop(end_pop[s]),
          .stat_pop(stat_pop[s]),
          .wr_grant(wr_grant[s]),
          .beat_req(beat_req[s]),
          .beat_backlog(beat_backlog[s]),
          .beat_head_first(beat_head_first[s]),
          .beat_head_slot(beat_head_slot[s*WTS_RX_BEAT_SLOT_W+:WTS_RX_BEAT_SLOT_W]),
          .beat_head_held(beat_head_held[s]),
          .beat_held(beat_held[s*WTS_BEAT_W+:WTS_BEAT_W]),
          .wr_req(wr_req[s]),
          .wr_urgent(wr_urgent[s]),
          .wr_beat(wr_beat[s*WTS_BEAT_W+:WTS_BEAT_W]),
          .wr_slot(wr_slot[s*WTS_RX_BEAT_SLOT_W+:WTS_RX_BEAT_SLOT_W]),
          .wr_hdr(wr_hdr[s]),
          .wr_hdr_row(wr_hdr_row[s*WTS_RX_HDR_ROW_W+:WTS_RX_HDR_ROW_W]),
          .stamp_req(stamp_req[s]),
          .stamp_req_ring(stamp_req_ring[s*WTS_RX_RING_W+:WTS_RX_RING_W]),
          .stamp_req_offset(stamp_req_offset[s*WTS_SUBCYCLE_W+:WTS_SUBCYCLE_W]),
          .stamp_req_slot(stamp_req_slot[s*WTS_RX_HDR_SLOT_W+:WTS_RX_HDR_SLOT_W]),
          .hdr_ready(hdr_ready[s]),
          .end_owed(end_owed[s]),
          .hdr_slot(hdr_slot[s*WTS_RX_HDR_SLOT_W+:WTS_RX_HDR_SLOT_W]),
          .hdr_beat0_held(hdr_beat0_held[s]),
          .hdr_beat0(hdr_beat0[s*WTS_BEAT_DATA_W+:WTS_BEAT_DATA_W]),
          .hdr_beat1_held(hdr_beat1_held[s]),
          .hdr_beat1(hdr_beat1[s*WTS_BEAT_DATA_W+:WTS_BEAT_DATA_W]),
          .end_req(end_req[s]),
          .end_len(end_len[s*WTS_LEN_W+:WTS_LEN_W]),
          .end_flags(end_flags[s*WTS_RX_FLAG_W+:WTS_RX_FLAG_W]),
          .stat_req(stat_req[s]),
          .stat_rec(stat_rec[s*WTS_RX_SREC_W+:WTS_RX_SREC_W])
      );
    end
  endgenerate

  // Staging write port and RAMs
  wire beat_ram_wr_en;
  wire [BEAT_ADDR_W-1:0] beat_ram_wr_addr;
  wire [WTS_BEAT_W-1:0] beat_ram_wr_data;
  wire beat_ram_rd_en;
  wire [BEAT_ADDR_W-1:0] beat_ram_rd_addr;
  wire [WTS_BEAT_W-1:0] beat_ram_rd_data;
  wire hdr_ram_wr_en;
  wire [HDR_ADDR_W-1:0] hdr_ram_wr_addr;
  wire [WTS_RX_HDR_RAM_W-1:0] hdr_ram_wr_data;
  wire hdr_ram_rd_en;
  wire [HDR_ADDR_W-1:0] hdr_ram_rd_addr;
  wire [WTS_RX_HDR_RAM_W-1:0] hdr_ram_rd_data;

  wts_rx_write #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .wr_req(wr_req),
      .wr_urgent(wr_urgent),
      .wr_beat(wr_beat),
      .wr_slot(wr_slot),
      .wr_hdr(wr_hdr),
      .wr_hdr_row(wr_hdr_row),
      .wr_grant(wr_grant),
      .beat_ram_wr_en(beat_ram_wr_en),
      .beat_ram_wr_addr(beat_ram_wr_addr),
      .beat_ram_wr_data(beat_ram_wr_data),
      .hdr_ram_wr_en(hdr_ram_wr_en),
      .hdr_ram_wr_addr(hdr_ram_wr_addr),
      .hdr_ram_wr_data(hdr_ram_wr_data)
  );

  wts_ram_1r1w #(
      .WIDTH(WTS_BEAT_W),
      .DEPTH(NUM_STREAMS * WTS_RX_BEAT_DEPTH)
  ) u_beat_ram (
      .clk(clk),
      .rd_en(beat_ram_rd_en),
      .rd_addr(beat_ram_rd_addr),
      .rd_data(beat_ram_rd_data),
      .wr_en(beat_ram_wr_en),
      .wr_addr(beat_ram_wr_addr),
      .wr_data(beat_ram_wr_data)
  );

  wts_ram_1r1w #(
      .WIDTH(WTS_RX_HDR_RAM_W),
      .DEPTH(NUM_STREAMS * WTS_RX_HDR_ROWS)
  ) u_hdr_ram (
      .clk(clk),
      .rd_en(hdr_ram_rd_en),
      .rd_addr(hdr_ram_rd_addr),
      .rd_data(hdr_ram_rd_data),
      .wr_en(hdr_ram_wr_en),
      .wr_addr(hdr_ram_wr_addr),
      .wr_data(hdr_ram_wr_data)
  );

  // Serve timestamp requests one a cycle, express streams first and the
  // highest port first in each group, so the fast ports wait least
  reg [STREAM_INDEX_W-1:0] stamp_index;
  reg stamp_any;
  integer q;
  always @(*) begin
    stamp_index = {STREAM_INDEX_W{1'b0}};
    stamp_any   = 1'b0;
    for (q = 0; q < NUM_STREAMS; q = q + 1) begin
      if (stamp_req[q] && (q % 2) != WTS_STREAM_EXPRESS) begin
        stamp_index = q[STREAM_INDEX_W-1:0];
        stamp_any   = 1'b1;
      end
    end
    for (q = 0; q < NUM_STREAMS; q = q + 1) begin
      if (stamp_req[q] && (q % 2) == WTS_STREAM_EXPRESS) begin
        stamp_index = q[STREAM_INDEX_W-1:0];
        stamp_any   = 1'b1;
      end
    end
  end

  genvar t;
  generate
    for (t = 0; t < NUM_STREAMS; t = t + 1) begin : g_stamp_grant
      assign stamp_grant[t] = stamp_any && (stamp_index == t);
    end
  endgenerate

  wire [PORT_INDEX_W-1:0] stamp_port = stamp_index[STREAM_INDEX_W-1:1];

  // Read the time values of the request's strobe cycle
  wire [WTS_RX_RING_DATA_W-1:0] ring_rd_data;

  wts_ram_1r1w #(
      .WIDTH(WTS_RX_RING_DATA_W),
      .DEPTH(WTS_RX_RING_DEPTH)
  ) u_ring_ram (
      .clk(clk),
      .rd_en(stamp_any),
      .rd_addr(stamp_req_ring[stamp_index*WTS_RX_RING_W+:WTS_RX_RING_W]),
      .rd_data(ring_rd_data),
      .wr_en(1'b1),
      .wr_addr(ring_wr),
      .wr_data({ptp_addend, ptp_resid, ptp_time})
  );

  // Launch the shared pipeline with the ring word
  reg stamp_launch_q;
  reg [WTS_SUBCYCLE_W-1:0] stamp_offset_q;
  reg [31:0] stamp_latency_q;
  reg [TAG_W-1:0] stamp_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_launch_q <= 1'b0;
    end else begin
      stamp_launch_q <= stamp_any;
    end
  end

  always @(posedge clk) begin
    stamp_offset_q <= stamp_req_offset[stamp_index*WTS_SUBCYCLE_W+:WTS_SUBCYCLE_W];
    stamp_latency_q <= rx_latency_q[stamp_port*32+:32];
    stamp_tag_q <= {stamp_index, stamp_req_slot[stamp_index*WTS_RX_HDR_SLOT_W+:WTS_RX_HDR_SLOT_W]};
  end

  // Delay the time and residence value to the stage that adds the amount
  wire [  WTS_TIME_W-1:0] ring_time = ring_rd_data[WTS_TIME_W-1:0];
  wire [ WTS_RESID_W-1:0] ring_resid = ring_rd_data[WTS_TIME_W+:WTS_RESID_W];
  wire [WTS_ADDEND_W-1:0] ring_addend = ring_rd_data[WTS_TIME_W+WTS_RESID_W+:WTS_ADDEND_W];
  reg  [  WTS_TIME_W-1:0] stamp_time_d1;
  reg  [  WTS_TIME_W-1:0] stamp_time_d2;
  reg  [ WTS_RESID_W-1:0] stamp_resid_d1;
  reg  [ WTS_RESID_W-1:0] stamp_resid_d2;

  always @(posedge clk) begin
    stamp_time_d1  <= ring_time;
    stamp_time_d2  <= stamp_time_d1;
    stamp_resid_d1 <= ring_resid;
    stamp_resid_d2 <= stamp_resid_d1;
  end

  // The residence value is taken from its delay stage, so its valid is unused
  wire stamp_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire stamp_resid_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WTS_TIME_W-1:0] stamp_ts;
  wire [WTS_RESID_W-1:0] stamp_ts_resid;

  wts_rx_stamp u_stamp (
      .clk(clk),
      .rst_n(rst_n),
      .stamp_launch(stamp_launch_q),
      .stamp_offset(stamp_offset_q),
      .stamp_addend(ring_addend),
      .stamp_latency(stamp_latency_q),
      .stamp_time(stamp_time_d2),
      .stamp_resid(stamp_resid_d2),
      .stamp_valid(stamp_valid),
      .stamp_resid_valid(stamp_resid_valid),
      .stamp_ts(stamp_ts),
      .stamp_ts_resid(stamp_ts_resid)
  );

  // Carry the stream and header slot beside the pipeline, and hold the
  // residence value until the time is ready
  reg [TAG_W-1:0] stamp_tag[0:WTS_RX_STAMP_LATENCY-1];
  reg [WTS_RESID_W-1:0] stamp_ts_resid_d1;
  reg [WTS_RESID_W-1:0] stamp_ts_resid_d2;
  integer d;

  always @(posedge clk) begin
    stamp_tag[0] <= stamp_tag_q;
    for (d = 1; d < WTS_RX_STAMP_LATENCY; d = d + 1) begin
      stamp_tag[d] <= stamp_tag[d-1];
    end
    stamp_ts_resid_d1 <= stamp_ts_resid;
    stamp_ts_resid_d2 <= stamp_ts_resid_d1;
  end

  wire [TAG_W-1:0] stamp_tag_out = stamp_tag[WTS_RX_STAMP_LATENCY-1];
  wire [STREAM_INDEX_W-1:0] stamp_done_stream = stamp_tag_out[TAG_W-1:WTS_RX_HDR_SLOT_W];
  assign stamp_done_slot = stamp_tag_out[WTS_RX_HDR_SLOT_W-1:0];

  generate
    for (t = 0; t < NUM_STREAMS; t = t + 1) begin : g_stamp_done
      assign stamp_done[t] = stamp_valid && (stamp_done_stream == t);
    end
  endgenerate

  // Keep each frame's timestamp by stream and header slot
  wire stamp_ram_rd_en;
  wire [STAMP_ADDR_W-1:0] stamp_ram_rd_addr;
  wire [WTS_RX_STAMP_W-1:0] stamp_ram_rd_data;

  wts_ram_1r1w #(
      .WIDTH(WTS_RX_STAMP_W),
      .DEPTH(NUM_STREAMS * WTS_RX_HDR_DEPTH)
  ) u_stamp_ram (
      .clk(clk),
      .rd_en(stamp_ram_rd_en),
      .rd_addr(stamp_ram_rd_addr),
      .rd_data(stamp_ram_rd_data),
      .wr_en(stamp_valid),
      .wr_addr(stamp_tag_out),
      .wr_data({stamp_ts_resid_d2, stamp_ts})
  );

  wts_rx_arb #(
      .NUM_STREAMS(NUM_STREAMS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .beat_req(beat_req),
      .beat_backlog(beat_backlog),
      .beat_head_first(beat_head_first),
      .beat_head_slot(beat_head_slot),
      .beat_head_held(beat_head_held),
      .beat_held(beat_held),
      .hdr_ready(hdr_ready),
      .end_owed(end_owed),
      .hdr_slot(hdr_slot),
      .hdr_beat0_held(hdr_beat0_held),
      .hdr_beat0(hdr_beat0),
      .hdr_beat1_held(hdr_beat1_held),
      .hdr_beat1(hdr_beat1),
      .end_req(end_req),
      .end_len(end_len),
      .end_flags(end_flags),
      .stat_req(stat_req),
      .stat_rec(stat_rec),
      .csr_tbl_slot_req(csr_tbl_slot_req),
      .beat_pop(beat_pop),
      .hdr_pop(hdr_pop),
      .end_pop(end_pop),
      .stat_pop(stat_pop),
      .beat_ram_rd_en(beat_ram_rd_en),
      .beat_ram_rd_addr(beat_ram_rd_addr),
      .beat_ram_rd_data(beat_ram_rd_data),
      .hdr_ram_rd_en(hdr_ram_rd_en),
      .hdr_ram_rd_addr(hdr_ram_rd_addr),
      .hdr_ram_rd_data(hdr_ram_rd_data),
      .stamp_ram_rd_en(stamp_ram_rd_en),
      .stamp_ram_rd_addr(stamp_ram_rd_addr),
      .stamp_ram_rd_data(stamp_ram_rd_data),
      .rx_beat_valid(rx_beat_valid),
      .rx_beat(rx_beat),
      .rx_hdr_valid(rx_hdr_valid),
      .rx_hdr(rx_hdr),
      .rx_end_valid(rx_end_valid),
      .rx_end(rx_end),
      .rx_slot_first(rx_slot_first),
      .rx_stat_valid(rx_stat_valid),
      .rx_stat(rx_stat)
  );

endmodule
