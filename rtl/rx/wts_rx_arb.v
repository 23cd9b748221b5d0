// rx beat and token arbitration

module wts_rx_arb (
    clk,
    rst_n,
    beat_req,
    beat_backlog,
    beat_head,
    beat_head_first,
    hdr_ready,
    end_owed,
    hdr_data,
    hdr_ts,
    hdr_resid,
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

  input wire clk;
  input wire rst_n;
  input wire [NUM_STREAMS-1:0] beat_req;
  input wire [NUM_STREAMS-1:0] beat_backlog;
  input wire [NUM_STREAMS*WTS_BEAT_W-1:0] beat_head;
  input wire [NUM_STREAMS-1:0] beat_head_first;
  input wire [NUM_STREAMS-1:0] hdr_ready;
  input wire [NUM_STREAMS-1:0] end_owed;
  input wire [NUM_STREAMS*WTS_HDR_DATA_W-1:0] hdr_data;
  input wire [NUM_STREAMS*WTS_TIME_W-1:0] hdr_ts;
  input wire [NUM_STREAMS*WTS_RESID_W-1:0] hdr_resid;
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
  reg [WTS_BEAT_W-1:0] arb_beat;
  reg arb_hdr_valid;
  reg [WTS_HDR_W-1:0] arb_hdr;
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
      assign express_mask[m] = (m % 2) == 0;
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

  // Headers in the cycle before a slot, express streams first. While a table
  // command of the parser or the forwarding unit waits, the first slot of every
  // management period carries no header, so the command gets a free slot
  // within a known time.
  wire mgmt_slot = (arb_slot_count == {WTS_MGMT_SLOT_W{1'b0}}) && csr_tbl_slot_req;
  wire hdr_phase = !arb_slot_first && !mgmt_slot;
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
      assign hdr_pop[2*g]   = hdr_phase && express_grant[g];
      assign hdr_pop[2*g+1] = hdr_phase && !(|express_req) && preempt_grant[g];
    end
  endgenerate

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_hdr_express_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(express_req),
      .advance(hdr_phase && |express_req),
      .grant(express_grant),
      .grant_index(express_index)
  );

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_hdr_preempt_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(preempt_req),
      .advance(hdr_phase && !(|express_req) && |preempt_req),
      .grant(preempt_grant),
      .grant_index(preempt_index)
  );

  wire [STREAM_INDEX_W-1:0] hdr_index = (|express_req) ? {express_index, 1'b0} : {preempt_index, 1'b1};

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
  reg [WTS_BEAT_W-1:0] beat_sel;
  reg [WTS_HDR_DATA_W-1:0] hdr_data_sel;
  reg [WTS_TIME_W-1:0] hdr_ts_sel;
  reg [WTS_RESID_W-1:0] hdr_resid_sel;
  reg [WTS_FRAME_TAG_W-1:0] hdr_tag_sel;
  reg [WTS_LEN_W-1:0] end_len_sel;
  reg [WTS_RX_FLAG_W-1:0] end_flags_sel;
  reg [WTS_FRAME_TAG_W-1:0] end_tag_sel;
  reg [WTS_RX_SREC_W-1:0] stat_sel;
  integer i;
  always @(*) begin
    beat_sel = {WTS_BEAT_W{1'b0}};
    hdr_data_sel = {WTS_HDR_DATA_W{1'b0}};
    hdr_ts_sel = {WTS_TIME_W{1'b0}};
    hdr_resid_sel = {WTS_RESID_W{1'b0}};
    hdr_tag_sel = {WTS_FRAME_TAG_W{1'b0}};
    end_len_sel = {WTS_LEN_W{1'b0}};
    end_flags_sel = {WTS_RX_FLAG_W{1'b0}};
    end_tag_sel = {WTS_FRAME_TAG_W{1'b0}};
    stat_sel = {WTS_RX_SREC_W{1'b0}};
    for (i = 0; i < NUM_STREAMS; i = i + 1) begin
      beat_sel = beat_sel | ({WTS_BEAT_W{beat_pop[i]}} & beat_head[i*WTS_BEAT_W+:WTS_BEAT_W]);
      hdr_data_sel = hdr_data_sel
          | ({WTS_HDR_DATA_W{hdr_pop[i]}} & hdr_data[i*WTS_HDR_DATA_W+:WTS_HDR_DATA_W]);
      hdr_ts_sel = hdr_ts_sel | ({WTS_TIME_W{hdr_pop[i]}} & hdr_ts[i*WTS_TIME_W+:WTS_TIME_W]);
      hdr_resid_sel = hdr_resid_sel
          | ({WTS_RESID_W{hdr_pop[i]}} & hdr_resid[i*WTS_RESID_W+:WTS_RESID_W]);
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
      arb_hdr_valid <= 1'b0;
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
      arb_hdr_valid  <= |hdr_pop;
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

  always @(posedge clk) begin
    arb_beat <= beat_sel;
    arb_beat[WTS_BEAT_STREAM_LSB+:WTS_STREAM_W] <= {
      {(WTS_STREAM_W - STREAM_INDEX_W) {1'b0}}, beat_index
    };

    arb_hdr <= {WTS_HDR_W{1'b0}};
    arb_hdr[WTS_HDR_DATA_LSB+:WTS_HDR_DATA_W] <= hdr_data_sel;
    arb_hdr[WTS_HDR_STREAM_LSB+:WTS_STREAM_W] <= {
      {(WTS_STREAM_W - STREAM_INDEX_W) {1'b0}}, hdr_index
    };
    arb_hdr[WTS_HDR_TAG_LSB+:WTS_FRAME_TAG_W] <= hdr_tag_sel;
    arb_hdr[WTS_HDR_TS_LSB+:WTS_TIME_W] <= hdr_ts_sel;
    arb_hdr[WTS_HDR_RESID_LSB+:WTS_RESID_W] <= hdr_resid_sel;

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

  assign rx_slot_first = arb_slot_first;
  assign rx_beat_valid = arb_beat_valid;
  assign rx_beat = arb_beat;
  assign rx_hdr_valid = arb_hdr_valid;
  assign rx_hdr = arb_hdr;
  assign rx_end_valid = arb_end_valid;
  assign rx_end = arb_end;
  assign rx_stat_valid = arb_stat_valid;
  assign rx_stat = arb_stat;

endmodule
