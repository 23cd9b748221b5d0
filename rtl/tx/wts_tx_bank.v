// Egress beat store bank

module wts_tx_bank (
    clk,
    rst_n,
    push,
    push_entry,
    claim,
    alloc_addr,
    fetch_req,
    fetch_urgency,
    fetch_addr,
    fetch_grant,
    read_entry
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_tx.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer ENTRIES = NUM_STREAMS * WTS_TX_FIFO_DEPTH;
  localparam integer ADDR_W = $clog2(ENTRIES);
  localparam integer COUNT_W = $clog2(NUM_STREAMS + 1);
  localparam integer SIDX_W = $clog2(NUM_STREAMS);

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WTS_TXQ_W-1:0] push_entry;
  input wire [NUM_STREAMS-1:0] claim;
  output wire [WTS_TX_ENTRY_W-1:0] alloc_addr;
  input wire [NUM_STREAMS-1:0] fetch_req;
  input wire [NUM_STREAMS*WTS_TX_URGENCY_W-1:0] fetch_urgency;
  input wire [NUM_STREAMS*WTS_TX_ENTRY_W-1:0] fetch_addr;
  output wire [NUM_STREAMS-1:0] fetch_grant;
  output wire [WTS_TXQ_W-1:0] read_entry;

  integer s;
  integer e;
  integer l;
  genvar g;

  // Free entries and the next one to allocate. The enables are gated with
  // the reset, because the state that drives them is unknown until the first
  // clock edge in reset and the RAM must not see an address beyond its depth.
  reg [ENTRIES-1:0] free_map;
  reg [ENTRIES-1:0] alloc_onehot;
  reg [ADDR_W-1:0] alloc_index;
  reg alloc_ok;
  wire alloc = rst_n && push && (claim != {NUM_STREAMS{1'b0}});

  // Pick the lowest free entry other than the present choice
  wire [ENTRIES-1:0] spare_map = free_map & ~alloc_onehot;
  reg [ENTRIES-1:0] spare_onehot;
  reg [ADDR_W-1:0] spare_index;

  always @(*) begin
    spare_onehot = spare_map & (~spare_map + 1'b1);
    spare_index  = {ADDR_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (spare_onehot[e]) begin
        spare_index = e[ADDR_W-1:0];
      end
    end
  end

  // Grant the read port to the most urgent requests, round robin among them
  reg [NUM_STREAMS-1:0] level_req[0:WTS_TX_URGENCY_LEVELS-1];
  reg [NUM_STREAMS-1:0] arb_req;

  always @(*) begin
    for (l = 0; l < WTS_TX_URGENCY_LEVELS; l = l + 1) begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        level_req[l][s] = fetch_req[s] &&
            (fetch_urgency[WTS_TX_URGENCY_W*s+:WTS_TX_URGENCY_W] == l[WTS_TX_URGENCY_W-1:0]);
      end
    end
    arb_req = fetch_req;
    for (l = 0; l < WTS_TX_URGENCY_LEVELS; l = l + 1) begin
      if (level_req[l] != {NUM_STREAMS{1'b0}}) begin
        arb_req = level_req[l];
      end
    end
  end

  wire [NUM_STREAMS-1:0] arb_grant;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SIDX_W-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_read_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .advance(1'b1),
      .grant(arb_grant),
      .grant_index(grant_index)
  );

  // Read the granted address once for every stream that asks for it, as the
  // members of a shared read do
  reg read_en;
  reg [ADDR_W-1:0] read_addr;
  reg [NUM_STREAMS-1:0] read_share;
  reg [COUNT_W-1:0] read_count;

  always @(*) begin
    read_en   = rst_n && (arb_grant != {NUM_STREAMS{1'b0}});
    read_addr = {ADDR_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      if (arb_grant[s]) begin
        read_addr = fetch_addr[WTS_TX_ENTRY_W*s+:ADDR_W];
      end
    end
    read_count = {COUNT_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      read_share[s] = read_en && fetch_req[s] && (fetch_addr[WTS_TX_ENTRY_W*s+:ADDR_W] == read_addr);
      read_count = read_count + {{(COUNT_W - 1) {1'b0}}, read_share[s]};
    end
  end

  assign fetch_grant = read_share;

  // Count the readers of each entry, and free it after the last one
  reg [COUNT_W-1:0] claim_count;
  reg [COUNT_W-1:0] reader_count[0:ENTRIES-1];
  reg [ENTRIES-1:0] free_set;

  always @(*) begin
    claim_count = {COUNT_W{1'b0}};
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      claim_count = claim_count + {{(COUNT_W - 1) {1'b0}}, claim[s]};
    end
  end

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      wire entry_alloc = alloc && alloc_onehot[g];
      wire entry_read = read_en && (read_addr == g[ADDR_W-1:0]);

      always @(*) begin
        free_set[g] = entry_read && (reader_count[g] == read_count);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reader_count[g] <= {COUNT_W{1'b0}};
        end else if (entry_alloc) begin
          reader_count[g] <= claim_count;
        end else if (entry_read) begin
          reader_count[g] <= reader_count[g] - read_count;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map <= {ENTRIES{1'b1}};
      alloc_onehot <= {ENTRIES{1'b0}};
      alloc_index <= {ADDR_W{1'b0}};
      alloc_ok <= 1'b0;
    end else begin
      free_map <= (free_map & ~(alloc ? alloc_onehot : {ENTRIES{1'b0}})) | free_set;
      if (alloc || !alloc_ok) begin
        alloc_onehot <= spare_onehot;
        alloc_index <= spare_index;
        alloc_ok <= (spare_map != {ENTRIES{1'b0}});
      end
    end
  end

  assign alloc_addr = {{(WTS_TX_ENTRY_W - ADDR_W) {1'b0}}, alloc_index};

  wts_ram_1r1w #(
      .WIDTH(WTS_TXQ_W),
      .DEPTH(ENTRIES)
  ) u_ram (
      .clk(clk),
      .rd_en(read_en),
      .rd_addr(read_addr),
      .rd_data(read_entry),
      .wr_en(alloc),
      .wr_addr(alloc_index),
      .wr_data(push_entry)
  );

endmodule
