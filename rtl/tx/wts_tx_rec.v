// Egress timestamp record store

module wts_tx_rec (
    clk,
    rst_n,
    push,
    push_record,
    push_claim,
    alloc_ptr,
    stream_req,
    stream_ptr,
    stream_grant,
    stamp_req,
    stamp_ptr,
    read_record
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_tx.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer ENTRIES = NUM_STREAMS * WTS_TX_REC_PER_STREAM;
  localparam integer ADDR_W = $clog2(ENTRIES);
  localparam integer COUNT_W = $clog2(NUM_STREAMS + 1);
  localparam integer SIDX_W = $clog2(NUM_STREAMS);

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WTS_TXR_W-1:0] push_record;
  input wire [NUM_STREAMS-1:0] push_claim;
  output wire [WTS_TX_REC_ENTRY_W-1:0] alloc_ptr;
  input wire [NUM_STREAMS-1:0] stream_req;
  // Pointers are as wide as the full build needs
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_STREAMS*WTS_TX_REC_ENTRY_W-1:0] stream_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [NUM_STREAMS-1:0] stream_grant;
  input wire stamp_req;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TX_REC_ENTRY_W-1:0] stamp_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [WTS_TXR_W-1:0] read_record;

  integer s;
  integer e;
  genvar g;

  // Allocate the lowest free entry. The enables are gated with the reset, as
  // in the beat store, so the RAM never sees an unknown enable.
  reg [ENTRIES-1:0] free_map;
  wire [ENTRIES-1:0] alloc_onehot = free_map & (~free_map + 1'b1);
  reg [ADDR_W-1:0] alloc_index;
  wire alloc = rst_n && push && (push_claim != {NUM_STREAMS{1'b0}});

  always @(*) begin
    alloc_index = {ADDR_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (alloc_onehot[e]) begin
        alloc_index = e[ADDR_W-1:0];
      end
    end
  end

  assign alloc_ptr = {{(WTS_TX_REC_ENTRY_W - ADDR_W) {1'b0}}, alloc_index};

  // Give the read to the timestamp unit first, then round robin to the
  // streams. A stream read either loads a record or releases it unread.
  wire [NUM_STREAMS-1:0] arb_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIDX_W-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(stamp_req ? {NUM_STREAMS{1'b0}} : stream_req),
      .advance(1'b1),
      .grant(arb_grant),
      .grant_index(grant_index)
  );

  assign stream_grant = arb_grant;

  reg read_en;
  reg [ADDR_W-1:0] read_addr;

  always @(*) begin
    read_en   = rst_n && (stamp_req || (arb_grant != {NUM_STREAMS{1'b0}}));
    read_addr = stamp_ptr[ADDR_W-1:0];
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      if (!stamp_req && arb_grant[s]) begin
        read_addr = stream_ptr[WTS_TX_REC_ENTRY_W*s+:ADDR_W];
      end
    end
  end

  // Count the readers of each entry, and free it after the last one
  reg [COUNT_W-1:0] claim_count;
  reg [COUNT_W-1:0] reader_count[0:ENTRIES-1];
  reg [ENTRIES-1:0] free_set;

  always @(*) begin
    claim_count = {COUNT_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      claim_count = claim_count + {{(COUNT_W - 1) {1'b0}}, push_claim[s]};
    end
  end

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      wire entry_alloc = alloc && alloc_onehot[g];
      wire entry_read = read_en && (read_addr == g[ADDR_W-1:0]);

      always @(*) begin
        free_set[g] = entry_read && (reader_count[g] == {{(COUNT_W - 1) {1'b0}}, 1'b1});
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reader_count[g] <= {COUNT_W{1'b0}};
        end else if (entry_alloc) begin
          reader_count[g] <= claim_count;
        end else if (entry_read) begin
          reader_count[g] <= reader_count[g] - 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map <= {ENTRIES{1'b1}};
    end else begin
      free_map <= (free_map & ~(alloc ? alloc_onehot : {ENTRIES{1'b0}})) | free_set;
    end
  end

  wts_ram_1r1w #(
      .WIDTH(WTS_TXR_W),
      .DEPTH(ENTRIES)
  ) u_ram (
      .clk(clk),
      .rd_en(read_en),
      .rd_addr(read_addr),
      .rd_data(read_record),
      .wr_en(alloc),
      .wr_addr(alloc_index),
      .wr_data(push_record)
  );

endmodule
