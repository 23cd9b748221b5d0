// rx staging write port

module wts_rx_write (
    clk,
    rst_n,
    wr_req,
    wr_urgent,
    wr_beat,
    wr_slot,
    wr_hdr,
    wr_hdr_row,
    wr_grant,
    beat_ram_wr_en,
    beat_ram_wr_addr,
    beat_ram_wr_data,
    hdr_ram_wr_en,
    hdr_ram_wr_addr,
    hdr_ram_wr_data
);

  parameter integer NUM_STREAMS = 24;

  `include "wts_defs.vh"
  `include "wts_rx.vh"

  localparam integer NUM_PORTS = NUM_STREAMS / 2;
  localparam integer STREAM_INDEX_W = $clog2(NUM_STREAMS);
  localparam integer PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer BEAT_ADDR_W = STREAM_INDEX_W + WTS_RX_BEAT_SLOT_W;
  localparam integer HDR_ADDR_W = STREAM_INDEX_W + WTS_RX_HDR_ROW_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_STREAMS-1:0] wr_req;
  input wire [NUM_STREAMS-1:0] wr_urgent;
  input wire [NUM_STREAMS*WTS_BEAT_W-1:0] wr_beat;
  input wire [NUM_STREAMS*WTS_RX_BEAT_SLOT_W-1:0] wr_slot;
  input wire [NUM_STREAMS-1:0] wr_hdr;
  input wire [NUM_STREAMS*WTS_RX_HDR_ROW_W-1:0] wr_hdr_row;
  output wire [NUM_STREAMS-1:0] wr_grant;
  output wire beat_ram_wr_en;
  output wire [BEAT_ADDR_W-1:0] beat_ram_wr_addr;
  output wire [WTS_BEAT_W-1:0] beat_ram_wr_data;
  output wire hdr_ram_wr_en;
  output wire [HDR_ADDR_W-1:0] hdr_ram_wr_addr;
  output wire [WTS_RX_HDR_RAM_W-1:0] hdr_ram_wr_data;

  // Split requests into express and preemptable streams
  wire [NUM_PORTS-1:0] express_req;
  wire [NUM_PORTS-1:0] preempt_req;
  wire [NUM_PORTS-1:0] express_grant;
  wire [NUM_PORTS-1:0] preempt_grant;
  wire [NUM_STREAMS-1:0] urgent_grant;
  wire [PORT_INDEX_W-1:0] express_index;
  wire [PORT_INDEX_W-1:0] preempt_index;
  wire [STREAM_INDEX_W-1:0] urgent_index;
  wire any_urgent = |wr_urgent;
  wire any_express = |express_req;
  genvar g;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_port
      assign express_req[g]  = wr_req[2*g];
      assign preempt_req[g]  = wr_req[2*g+1];
      assign wr_grant[2*g]   = any_urgent ? urgent_grant[2*g] : express_grant[g];
      assign wr_grant[2*g+1] = any_urgent ? urgent_grant[2*g+1] : !any_express && preempt_grant[g];
    end
  endgenerate

  // A stream with two beats held goes first, so that its next beat finds an
  // entry. Otherwise express streams go ahead of preemptable ones, with
  // round-robin at each level.
  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_urgent_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wr_urgent),
      .advance(any_urgent),
      .grant(urgent_grant),
      .grant_index(urgent_index)
  );

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_express_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(express_req),
      .advance(!any_urgent && any_express),
      .grant(express_grant),
      .grant_index(express_index)
  );

  wts_rr_arb #(
      .N(NUM_PORTS)
  ) u_preempt_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(preempt_req),
      .advance(!any_urgent && !any_express),
      .grant(preempt_grant),
      .grant_index(preempt_index)
  );

  wire [STREAM_INDEX_W-1:0] grant_stream = any_urgent ? urgent_index
      : any_express ? {express_index, 1'b0} : {preempt_index, 1'b1};

  // Select the granted beat
  reg [WTS_BEAT_W-1:0] beat_sel;
  reg [WTS_RX_BEAT_SLOT_W-1:0] slot_sel;
  reg hdr_sel;
  reg [WTS_RX_HDR_ROW_W-1:0] hdr_row_sel;
  integer i;
  always @(*) begin
    beat_sel = {WTS_BEAT_W{1'b0}};
    slot_sel = {WTS_RX_BEAT_SLOT_W{1'b0}};
    hdr_sel = 1'b0;
    hdr_row_sel = {WTS_RX_HDR_ROW_W{1'b0}};
    for (i = 0; i < NUM_STREAMS; i = i + 1) begin
      beat_sel = beat_sel | ({WTS_BEAT_W{wr_grant[i]}} & wr_beat[i*WTS_BEAT_W+:WTS_BEAT_W]);
      slot_sel = slot_sel
          | ({WTS_RX_BEAT_SLOT_W{wr_grant[i]}} & wr_slot[i*WTS_RX_BEAT_SLOT_W+:WTS_RX_BEAT_SLOT_W]);
      hdr_sel = hdr_sel | (wr_grant[i] & wr_hdr[i]);
      hdr_row_sel = hdr_row_sel
          | ({WTS_RX_HDR_ROW_W{wr_grant[i]}} & wr_hdr_row[i*WTS_RX_HDR_ROW_W+:WTS_RX_HDR_ROW_W]);
    end
  end

  // Write both RAMs in the cycle of the grant
  assign beat_ram_wr_en = |wr_req;
  assign beat_ram_wr_addr = {grant_stream, slot_sel};
  assign beat_ram_wr_data = beat_sel;
  assign hdr_ram_wr_en = hdr_sel;
  assign hdr_ram_wr_addr = {grant_stream, hdr_row_sel};
  assign hdr_ram_wr_data = beat_sel[WTS_BEAT_DATA_LSB+:WTS_BEAT_DATA_W];

endmodule
