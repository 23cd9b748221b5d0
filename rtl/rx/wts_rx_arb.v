// rx beat and token arbitration

module wts_rx_arb (
    clk,
    rst_n,
    beat_req,
    beat_backlog,
    beat_head_first,
    beat_head_slot,
    beat_head_held,
    beat_held,
    hdr_ready,
    end_owed,
    hdr_slot,
    hdr_beat0_held,
    hdr_beat0,
    hdr_beat1_held,
    hdr_beat1,
    end_req,
    end_len,
    end_flags,
    stat_req,
    stat_rec,
    csr_tbl_slot_req,
    beat_pop,
    hdr_pop,
    end_pop,
    stat_pop,
    beat_ram_rd_en,
    beat_ram_rd_addr,
    beat_ram_rd_data,
    hdr_ram_rd_en,
    hdr_ram_rd_addr,
    hdr_ram_rd_data,
    stamp_ram_rd_en,
    stamp_ram_rd_addr,
    stamp_ram_rd_data,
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

  parameter integer NUM_STREAMS = 24;

  `include "wts_defs.vh"
  `include "wts_rx.vh"

  localparam integer NUM_PORTS = NUM_STREAMS / 2;
  localparam integer STREAM_INDEX_W = $clog2(NUM_STREAMS);
  localparam integer PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer BEAT_ADDR_W = STREAM_INDEX_W + WTS_RX_BEAT_SLOT_W;
  localparam integer HDR_ADDR_W = STREAM_INDEX_W + WTS_RX_HDR_ROW_W;
  localparam integer STAMP_ADDR_W = STREAM_INDEX_W + WTS_RX_HDR_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_STREAMS-1:0] beat_req;
  input wire [NUM_STREAMS-1:0] beat_backlog;
  input wire [NUM_STREAMS-1:0] beat_head_first;
  input wire [NUM_STREAMS*WTS_RX_BEAT_SLOT_W-1:0] beat_head_slot;
  input wire [NUM_STREAMS-1:0] beat_head_held;
  input wire [NUM_STREAMS*WTS_BEAT_W-1:0] beat_held;
  input wire [NUM_STREAMS-1:0] hdr_ready;
  input wire [NUM_STREAMS-1:0] end_owed;
  input wire [NUM_STREAMS*WTS_RX_HDR_SLOT_W-1:0] hdr_slot;
  input wire [NUM_STREAMS-1:0] hdr_beat0_held;
  input wire [NUM_STREAMS*WTS_BEAT_DATA_W-1:0] hdr_beat0;
  input wire [NUM_STREAMS-1:0] hdr_beat1_held;
  input wire [NUM_STREAMS*WTS_BEAT_DATA_W-1:0] hdr_beat1;
  input wire [NUM_STREAMS-1:0] end_req;
  input wire [NUM_STREAMS*WTS_LEN_W-1:0] end_len;
  input wire [NUM_STREAMS*WTS_RX_FLAG_W-1:0] end_flags;
  input wire [NUM_STREAMS-1:0] stat_req;
  input wire [NUM_STREAMS*WTS_RX_SREC_W-1:0] stat_rec;
  input wire csr_tbl_slot_req;
  output wire [NUM_STREAMS-1:0] beat_pop;
  output wire [NUM_STREAMS-1:0] hdr_pop;
  output wire [NUM_STREAMS-1:0] end_pop;
  output wire [NUM_STREAMS-1:0] stat_pop;
  output wire beat_ram_rd_en;
  output wire [BEAT_ADDR_W-1:0] beat_ram_rd_addr;
  input wire [WTS_BEAT_W-1:0] beat_ram_rd_data;
  output wire hdr_ram_rd_en;
  output wire [HDR_ADDR_W-1:0] hdr_ram_rd_addr;
  input wire [WTS_RX_HDR_RAM_W-1:0] hdr_ram_rd_data;
  output wire stamp_ram_rd_en;
  output wire [STAMP_ADDR_W-1:0] stamp_ram_rd_addr;
  input wire [WTS_RX_STAMP_W-1:0] stamp_ram_rd_data;
  output wire rx_beat_valid;
  output wire [WTS_BEAT_W-1:0] rx_beat;
  output wire rx_hdr_valid;
  output wire [WTS_HDR_W-1:0] rx_hdr;
  output wire rx_end_valid;
  output wire [WTS_END_W-1:0] rx_end;
  output wire rx_slot_first;
  output wire rx_stat_valid;
  output wire [WTS_RXS_W-1:0] rx_stat;

  reg arb_slot_first;
  reg [WTS_MGMT_SLOT_W-1:0] arb_slot_count;
  reg arb_beat_valid;
  reg [STREAM_INDEX_W-1:0] arb_beat_stream;
  reg arb_beat_held;
  reg [WTS_BEAT_W-1:0] arb_beat_snap;
  reg arb_hdr_valid;
  reg [STREAM_INDEX_W-1:0] arb_hdr_stream;
  reg [WTS_FRAME_TAG_W-1:0] arb_hdr_tag_out;
  reg [WTS_BEAT_DATA_W-1:0] arb_hdr_beat0_ram;
  reg arb_end_valid;
  reg [WTS_END_W-1:0] arb_end;
  reg arb_stat_valid;
  reg [WTS_RXS_W-1:0] arb_stat;
  reg [NUM_STREAMS*WTS_FRAME_TAG_W-1:0] arb_hdr_tag;
  reg [NUM_STREAMS*WTS_FRAME_TAG_W-1:0] arb_end_tag;

  // Beats in four levels, round-robin within each: express streams with a
  // first beat or a backlog, preemptable streams with a backlog, other express
  // streams, other preemptable streams. Express headers wait for their first
  // beats, and cut-through reads for the beats behind them, so no preemptable
  // beat goes ahead of an express beat unless its stream nears overflow.
  wire [NUM_STREAMS-1:0] express_mask;
  genvar m;
  generate
    for (m = 0; m < NUM_STREAMS; m = m + 1) begin : g_express_mask
      assign express_mask[m] = (m % 2) == WTS_STREAM_EXPRESS;
    end
  endgenerate

  wire [NUM_STREAMS-1:0] urgent_express = beat_req & express_mask & (beat_head_first | beat_backlog);
  wire [NUM_STREAMS-1:0] urgent_preempt = beat_backlog & ~express_mask;
  wire [NUM_STREAMS-1:0] normal_express = beat_req & express_mask;
  wire [NUM_STREAMS-1:0] urgent_req = (|urgent_express) ? urgent_express : urgent_preempt;
  wire [NUM_STREAMS-1:0] normal_req = (|normal_express) ? normal_express : beat_req;
  wire any_urgent = (|urgent_express) || (|urgent_preempt);
  wire [NUM_STREAMS-1:0] urgent_grant;
  wire [NUM_STREAMS-1:0] normal_grant;
  wire [STREAM_INDEX_W-1:0] urgent_index;
  wire [STREAM_INDEX_W-1:0] normal_index;

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_beat_urgent_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(urgent_req),
      .advance(any_urgent),
      .grant(urgent_grant),
      .grant_index(urgent_index)
  );

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_beat_normal_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(normal_req),
      .advance(!any_urgent && |beat_req),
      .grant(normal_grant),
      .grant_index(normal_index)
  );

  assign beat_pop = any_urgent ? urgent_grant : normal_grant;
  wire [STREAM_INDEX_W-1:0] beat_index = any_urgent ? urgent_index : normal_index;

  // Headers take two cycles of the header RAM. A header is chosen in the first
  // cycle of a slot, express streams first, and its beat 0 row is read. In the
  // second cycle its beat 1 row and its timestamp are read and the choice is
  // confirmed, unless the slot is a management slot. While a table command of
  // the parser or the forwarding unit waits, the first slot of every
  // management period carries no header, so the command gets a free slot
  // within a known time.
  reg hsel_valid;
  reg hsel_express;
  reg [STREAM_INDEX_W-1:0] hsel_stream;
  reg [NUM_PORTS-1:0] hsel_port_grant;
  reg [WTS_RX_HDR_SLOT_W-1:0] hsel_slot;
  reg hsel_beat0_held;
  reg [WTS_BEAT_DATA_W-1:0] hsel_beat0;
  reg hsel_beat1_held;
  reg [WTS_BEAT_DATA_W-1:0] hsel_beat1;

  wire mgmt_slot = (arb_slot_count == {WTS_MGMT_SLOT_W{1'b0}}) && csr_tbl_slot_req;
  wire hdr_choose = arb_slot_first;
  wire hdr_confirm = !arb_slot_first && hsel_valid && !mgmt_slot;
  wire [NUM_STREAMS-1:0] hdr_eligible = (hdr_ready | (beat_pop & beat_head_first)) & ~end_owed;
  wire [NUM_PORTS-1:0] express_req;
  wire [NUM_PORTS-1:0] preempt_req;
  wire [NUM_PORTS-1:0] express_grant;
  wire [NUM_PORTS-1:0] preempt_grant;
  wire [PORT_INDEX_W-1:0] express_index;
  wire [PORT_INDEX_W-1:0] preempt_index;
  genvar g;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_port
      assign express_req[g] = hdr_eligible[2*g];
      assign preempt_req[g] = hdr_eligible[2*g+1];
      assign hdr_pop[2*g]   = hdr_confirm && hsel_express && hsel_port_grant[g];
      assign hdr_pop[2*g+1] = hdr_confirm && !hsel_express && hsel_port_grant[g];
    end
  endgenerate

  // The arbiters choose in the first cycle and move past the confirmed grant
  // in the second
  wire any_express = |express_req;
  wire [NUM_PORTS-1:0] express_arb_req = hdr_choose ? express_req : hsel_port_grant;
  wire [NUM_PORTS-1:0] preempt_arb_req = hdr_choose ? preempt_req : hsel_port_grant;

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_hdr_express_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(express_arb_req),
      .advance(hdr_confirm && hsel_express),
      .grant(express_grant),
      .grant_index(express_index)
  );

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_hdr_preempt_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(preempt_arb_req),
      .advance(hdr_confirm && !hsel_express),
      .grant(preempt_grant),
      .grant_index(preempt_index)
  );

  wire [STREAM_INDEX_W-1:0] hdr_index = any_express ? {express_index, 1'b0} : {preempt_index, 1'b1};
  wire [NUM_STREAMS-1:0] hdr_grant;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_hdr_grant
      assign hdr_grant[2*g]   = any_express && express_grant[g];
      assign hdr_grant[2*g+1] = !any_express && preempt_grant[g];
    end
  endgenerate

  // End tokens in the first cycle of a slot
  wire end_phase = arb_slot_first;
  wire [NUM_STREAMS-1:0] end_grant;
  wire [STREAM_INDEX_W-1:0] end_index;

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_end_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(end_req),
      .advance(end_phase && |end_req),
      .grant(end_grant),
      .grant_index(end_index)
  );

  assign end_pop = end_phase ? end_grant : {NUM_STREAMS{1'b0}};

  // Statistics, one per cycle
  wire [STREAM_INDEX_W-1:0] stat_index;

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_stat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(stat_req),
      .advance(|stat_req),
      .grant(stat_pop),
      .grant_index(stat_index)
  );

  // Select the granted entries
  reg [WTS_RX_BEAT_SLOT_W-1:0] beat_slot_sel;
  reg beat_held_sel;
  reg [WTS_BEAT_W-1:0] beat_sel;
  reg [WTS_RX_HDR_SLOT_W-1:0] hdr_slot_sel;
  reg hdr_beat0_held_sel;
  reg [WTS_BEAT_DATA_W-1:0] hdr_beat0_sel;
  reg hdr_beat1_held_sel;
  reg [WTS_BEAT_DATA_W-1:0] hdr_beat1_sel;
  reg [WTS_FRAME_TAG_W-1:0] hdr_tag_sel;
  reg [WTS_LEN_W-1:0] end_len_sel;
  reg [WTS_RX_FLAG_W-1:0] end_flags_sel;
  reg [WTS_FRAME_TAG_W-1:0] end_tag_sel;
  reg [WTS_RX_SREC_W-1:0] stat_sel;
  integer i;
  always @(*) begin
    beat_slot_sel = {WTS_RX_BEAT_SLOT_W{1'b0}};
    beat_held_sel = 1'b0;
    beat_sel = {WTS_BEAT_W{1'b0}};
    hdr_slot_sel = {WTS_RX_HDR_SLOT_W{1'b0}};
    hdr_beat0_held_sel = 1'b0;
    hdr_beat0_sel = {WTS_BEAT_DATA_W{1'b0}};
    hdr_beat1_held_sel = 1'b0;
    hdr_beat1_sel = {WTS_BEAT_DATA_W{1'b0}};
    hdr_tag_sel = {WTS_FRAME_TAG_W{1'b0}};
    end_len_sel = {WTS_LEN_W{1'b0}};
    end_flags_sel = {WTS_RX_FLAG_W{1'b0}};
    end_tag_sel = {WTS_FRAME_TAG_W{1'b0}};
    stat_sel = {WTS_RX_SREC_W{1'b0}};
    for (i = 0; i < NUM_STREAMS; i = i + 1) begin
      beat_slot_sel = beat_slot_sel | ({WTS_RX_BEAT_SLOT_W{beat_pop[i]}}
          & beat_head_slot[i*WTS_RX_BEAT_SLOT_W+:WTS_RX_BEAT_SLOT_W]);
      beat_held_sel = beat_held_sel | (beat_pop[i] & beat_head_held[i]);
      beat_sel = beat_sel | ({WTS_BEAT_W{beat_pop[i]}} & beat_held[i*WTS_BEAT_W+:WTS_BEAT_W]);
      hdr_slot_sel = hdr_slot_sel
          | ({WTS_RX_HDR_SLOT_W{hdr_grant[i]}} & hdr_slot[i*WTS_RX_HDR_SLOT_W+:WTS_RX_HDR_SLOT_W]);
      hdr_beat0_held_sel = hdr_beat0_held_sel | (hdr_grant[i] & hdr_beat0_held[i]);
      hdr_beat0_sel = hdr_beat0_sel
          | ({WTS_BEAT_DATA_W{hdr_grant[i]}} & hdr_beat0[i*WTS_BEAT_DATA_W+:WTS_BEAT_DATA_W]);
      hdr_beat1_held_sel = hdr_beat1_held_sel | (hdr_grant[i] & hdr_beat1_held[i]);
      hdr_beat1_sel = hdr_beat1_sel
          | ({WTS_BEAT_DATA_W{hdr_grant[i]}} & hdr_beat1[i*WTS_BEAT_DATA_W+:WTS_BEAT_DATA_W]);
      hdr_tag_sel = hdr_tag_sel
          | ({WTS_FRAME_TAG_W{hdr_pop[i]}} & arb_hdr_tag[i*WTS_FRAME_TAG_W+:WTS_FRAME_TAG_W]);
      end_len_sel = end_len_sel | ({WTS_LEN_W{end_pop[i]}} & end_len[i*WTS_LEN_W+:WTS_LEN_W]);
      end_flags_sel = end_flags_sel
          | ({WTS_RX_FLAG_W{end_pop[i]}} & end_flags[i*WTS_RX_FLAG_W+:WTS_RX_FLAG_W]);
      end_tag_sel = end_tag_sel
          | ({WTS_FRAME_TAG_W{end_pop[i]}} & arb_end_tag[i*WTS_FRAME_TAG_W+:WTS_FRAME_TAG_W]);
      stat_sel = stat_sel | ({WTS_RX_SREC_W{stat_pop[i]}} & stat_rec[i*WTS_RX_SREC_W+:WTS_RX_SREC_W]);
    end
  end

  // Register the outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_slot_first <= 1'b1;
      arb_slot_count <= {WTS_MGMT_SLOT_W{1'b0}};
      arb_beat_valid <= 1'b0;
      arb_beat_held <= 1'b0;
      arb_hdr_valid <= 1'b0;
      hsel_valid <= 1'b0;
      arb_end_valid <= 1'b0;
      arb_stat_valid <= 1'b0;
      arb_hdr_tag <= {NUM_STREAMS * WTS_FRAME_TAG_W{1'b0}};
      arb_end_tag <= {NUM_STREAMS * WTS_FRAME_TAG_W{1'b0}};
    end else begin
      arb_slot_first <= !arb_slot_first;
      if (!arb_slot_first) begin
        arb_slot_count <= arb_slot_count + 1'b1;
      end
      arb_beat_valid <= |beat_pop;
      arb_beat_held  <= beat_held_sel;
      arb_hdr_valid  <= hdr_confirm;
      if (hdr_choose) begin
        hsel_valid <= |hdr_grant;
      end
      arb_end_valid  <= |end_pop;
      arb_stat_valid <= |stat_pop;
      for (i = 0; i < NUM_STREAMS; i = i + 1) begin
        if (hdr_pop[i]) begin
          arb_hdr_tag[i*WTS_FRAME_TAG_W+:WTS_FRAME_TAG_W] <=
              arb_hdr_tag[i*WTS_FRAME_TAG_W+:WTS_FRAME_TAG_W] + 1'b1;
        end
        if (end_pop[i]) begin
          arb_end_tag[i*WTS_FRAME_TAG_W+:WTS_FRAME_TAG_W] <=
              arb_end_tag[i*WTS_FRAME_TAG_W+:WTS_FRAME_TAG_W] + 1'b1;
        end
      end
    end
  end

  // Hold the header choice and the words that are not written yet
  always @(posedge clk) begin
    if (hdr_choose) begin
      hsel_express <= any_express;
      hsel_stream <= hdr_index;
      hsel_port_grant <= any_express ? express_grant : preempt_grant;
      hsel_slot <= hdr_slot_sel;
      hsel_beat0_held <= hdr_beat0_held_sel;
      hsel_beat0 <= hdr_beat0_sel;
      hsel_beat1_held <= hdr_beat1_held_sel;
      hsel_beat1 <= hdr_beat1_sel;
    end else begin
      arb_hdr_beat0_ram <= hdr_ram_rd_data[WTS_BEAT_DATA_W-1:0];
      arb_hdr_stream <= hsel_stream;
      arb_hdr_tag_out <= hdr_tag_sel;
    end
  end

  // Read the beat RAM at the grant and keep a beat that is not written yet
  always @(posedge clk) begin
    arb_beat_stream <= beat_index;
    arb_beat_snap   <= beat_sel;
  end

  // Register the end and statistics records
  always @(posedge clk) begin
    arb_end <= {WTS_END_W{1'b0}};
    arb_end[WTS_END_STREAM_LSB+:WTS_STREAM_W] <= {
      {(WTS_STREAM_W - STREAM_INDEX_W) {1'b0}}, end_index
    };
    arb_end[WTS_END_TAG_LSB+:WTS_FRAME_TAG_W] <= end_tag_sel;
    arb_end[WTS_END_LEN_LSB+:WTS_LEN_W] <= end_len_sel;
    arb_end[WTS_END_FCS_LSB] <= end_flags_sel[WTS_RX_FLAG_FCS];
    arb_end[WTS_END_OVERSIZE_LSB] <= end_flags_sel[WTS_RX_FLAG_OVERSIZE];
    arb_end[WTS_END_MACERR_LSB] <= end_flags_sel[WTS_RX_FLAG_MACERR];
    arb_end[WTS_END_OVERFLOW_LSB] <= end_flags_sel[WTS_RX_FLAG_OVERFLOW];

    arb_stat <= {WTS_RXS_W{1'b0}};
    arb_stat[WTS_RXS_PORT_LSB+:WTS_PORT_W] <= {
      {(WTS_PORT_W - STREAM_INDEX_W + 1) {1'b0}}, stat_index[STREAM_INDEX_W-1:1]
    };
    arb_stat[WTS_RXS_PMAC_LSB] <= stat_index[0];
    arb_stat[WTS_RXS_LEN_LSB+:WTS_LEN_W] <= stat_sel[WTS_RX_SREC_LEN_LSB+:WTS_LEN_W];
    arb_stat[WTS_RXS_GOOD_LSB] <= stat_sel[WTS_RX_SREC_GOOD];
    arb_stat[WTS_RXS_FCS_LSB] <= stat_sel[WTS_RX_SREC_FCS];
    arb_stat[WTS_RXS_RUNT_LSB] <= stat_sel[WTS_RX_SREC_RUNT];
    arb_stat[WTS_RXS_OVERSIZE_LSB] <= stat_sel[WTS_RX_SREC_OVERSIZE];
    arb_stat[WTS_RXS_MACERR_LSB] <= stat_sel[WTS_RX_SREC_MACERR];
    arb_stat[WTS_RXS_OVERFLOW_LSB] <= stat_sel[WTS_RX_SREC_OVERFLOW];
    arb_stat[WTS_RXS_DOWN_LSB] <= stat_sel[WTS_RX_SREC_DOWN];
  end

  // RAM reads
  assign beat_ram_rd_en = |beat_pop;
  assign beat_ram_rd_addr = {beat_index, beat_slot_sel};
  assign hdr_ram_rd_en = hdr_choose ? |hdr_grant : hsel_valid;
  assign hdr_ram_rd_addr = hdr_choose ? {hdr_index, hdr_slot_sel, 1'b0} : {hsel_stream, hsel_slot, 1'b1};
  assign stamp_ram_rd_en = !hdr_choose && hsel_valid;
  assign stamp_ram_rd_addr = {hsel_stream, hsel_slot};

  // Beat bus from the RAM read register or the held beat
  reg [WTS_BEAT_W-1:0] beat_out;
  always @(*) begin
    beat_out = arb_beat_held ? arb_beat_snap : beat_ram_rd_data;
    beat_out[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W] = {
      {(WTS_STREAM_W - STREAM_INDEX_W) {1'b0}}, arb_beat_stream
    };
  end

  // Header token from the RAM rows or the held words
  reg [WTS_HDR_W-1:0] hdr_out;
  always @(*) begin
    hdr_out = {WTS_HDR_W{1'b0}};
    hdr_out[WTS_HDR_DATA_LSB+:WTS_BEAT_DATA_W] = hsel_beat0_held ? hsel_beat0 : arb_hdr_beat0_ram;
    hdr_out[WTS_HDR_DATA_LSB+WTS_BEAT_DATA_W+:WTS_BEAT_DATA_W] = hsel_beat1_held ? hsel_beat1
        : hdr_ram_rd_data[WTS_BEAT_DATA_W-1:0];
    hdr_out[WTS_HDR_STREAM_LSB+:WTS_STREAM_W] = {
      {(WTS_STREAM_W - STREAM_INDEX_W) {1'b0}}, arb_hdr_stream
    };
    hdr_out[WTS_HDR_TAG_LSB+:WTS_FRAME_TAG_W] = arb_hdr_tag_out;
    hdr_out[WTS_HDR_TS_LSB+:WTS_TIME_W] = stamp_ram_rd_data[WTS_TIME_W-1:0];
    hdr_out[WTS_HDR_RESID_LSB+:WTS_RESID_W] = stamp_ram_rd_data[WTS_TIME_W+:WTS_RESID_W];
  end

  assign rx_slot_first = arb_slot_first;
  assign rx_beat_valid = arb_beat_valid;
  assign rx_beat = beat_out;
  assign rx_hdr_valid = arb_hdr_valid;
  assign rx_hdr = hdr_out;
  assign rx_end_valid = arb_end_valid;
  assign rx_end = arb_end;
  assign rx_stat_valid = arb_stat_valid;
  assign rx_stat = arb_stat;

endmodule
