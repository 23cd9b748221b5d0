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
  localparam integer READ_PORTS = (NUM_PORTS + WTS_TX_PORTS_PER_READ - 1) / WTS_TX_PORTS_PER_READ;
  // Hold one more entry per read port for the releases still in flight
  localparam integer ENTRIES = NUM_STREAMS * WTS_TX_FIFO_DEPTH + READ_PORTS;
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
  output wire [READ_PORTS*WTS_TXQ_W-1:0] read_entry;

  integer s;
  integer e;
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

  // Split the streams by port over the read ports of the copies
  reg [NUM_STREAMS-1:0] port_streams[0:READ_PORTS-1];
  integer r;

  always @(*) begin
    for (r = 0; r < READ_PORTS; r = r + 1) begin
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        port_streams[r][s] = ((s / 2) % READ_PORTS) == r;
      end
    end
  end

  wire [READ_PORTS-1:0] read_en;
  wire [ADDR_W*READ_PORTS-1:0] read_addr;
  wire [COUNT_W*READ_PORTS-1:0] read_count;
  wire [NUM_STREAMS*READ_PORTS-1:0] read_share;
  genvar rp;

  generate
    for (rp = 0; rp < READ_PORTS; rp = rp + 1) begin : g_read
      wire [NUM_STREAMS-1:0] port_req = fetch_req & port_streams[rp];

      // Grant the read port to the most urgent requests, round robin among them
      reg [NUM_STREAMS-1:0] level_req[0:WTS_TX_URGENCY_LEVELS-1];
      reg [NUM_STREAMS-1:0] arb_req;
      integer ls;
      integer ll;

      always @(*) begin
        for (ll = 0; ll < WTS_TX_URGENCY_LEVELS; ll = ll + 1) begin
          for (ls = 0; ls < NUM_STREAMS; ls = ls + 1) begin
            level_req[ll][ls] = port_req[ls] &&
                (fetch_urgency[WTS_TX_URGENCY_W*ls+:WTS_TX_URGENCY_W] == ll[WTS_TX_URGENCY_W-1:0]);
          end
        end
        arb_req = port_req;
        for (ll = 0; ll < WTS_TX_URGENCY_LEVELS; ll = ll + 1) begin
          if (level_req[ll] != {NUM_STREAMS{1'b0}}) begin
            arb_req = level_req[ll];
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

      // Read the granted address once for every stream of the port that asks
      // for it, as the members of a shared read do
      reg port_read_en;
      reg [ADDR_W-1:0] port_read_addr;
      reg [NUM_STREAMS-1:0] port_share;
      reg [COUNT_W-1:0] port_count;

      always @(*) begin
        port_read_en   = rst_n && (arb_grant != {NUM_STREAMS{1'b0}});
        port_read_addr = {ADDR_W{1'b0}};
        for (ls = 0; ls < NUM_STREAMS; ls = ls + 1) begin
          if (arb_grant[ls]) begin
            port_read_addr = fetch_addr[WTS_TX_ENTRY_W*ls+:ADDR_W];
          end
        end
        port_count = {COUNT_W{1'b0}};
        for (ls = 0; ls < NUM_STREAMS; ls = ls + 1) begin
          port_share[ls] = port_read_en && port_req[ls] &&
              (fetch_addr[WTS_TX_ENTRY_W*ls+:ADDR_W] == port_read_addr);
          port_count = port_count + {{(COUNT_W - 1) {1'b0}}, port_share[ls]};
        end
      end

      assign read_en[rp] = port_read_en;
      assign read_addr[ADDR_W*rp+:ADDR_W] = port_read_addr;
      assign read_count[COUNT_W*rp+:COUNT_W] = port_count;
      assign read_share[NUM_STREAMS*rp+:NUM_STREAMS] = port_share;

      // Keep one copy of the entries per read port
      wts_ram_1r1w #(
          .WIDTH(WTS_TXQ_W),
          .DEPTH(ENTRIES)
      ) u_ram (
          .clk(clk),
          .rd_en(port_read_en),
          .rd_addr(port_read_addr),
          .rd_data(read_entry[WTS_TXQ_W*rp+:WTS_TXQ_W]),
          .wr_en(alloc),
          .wr_addr(alloc_index),
          .wr_data(push_entry)
      );
    end
  endgenerate

  reg [NUM_STREAMS-1:0] grant_any;

  always @(*) begin
    grant_any = {NUM_STREAMS{1'b0}};
    for (r = 0; r < READ_PORTS; r = r + 1) begin
      grant_any = grant_any | read_share[NUM_STREAMS*r+:NUM_STREAMS];
    end
  end

  assign fetch_grant = grant_any;

  // Apply each read to the reader counts one cycle after its grant, to keep
  // the arbitration and the per-entry count compare in separate cycles. An
  // entry with its release in flight is not yet on the free map and cannot
  // be allocated.
  reg [READ_PORTS-1:0] release_en;
  reg [ADDR_W*READ_PORTS-1:0] release_addr;
  reg [COUNT_W*READ_PORTS-1:0] release_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_en <= {READ_PORTS{1'b0}};
      release_addr <= {(ADDR_W * READ_PORTS) {1'b0}};
      release_count <= {(COUNT_W * READ_PORTS) {1'b0}};
    end else begin
      release_en <= read_en;
      release_addr <= read_addr;
      release_count <= read_count;
    end
  end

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
      reg entry_release;
      reg [COUNT_W-1:0] entry_count;
      integer er;

      // Sum the streams that read the entry on every port in the last cycle
      always @(*) begin
        entry_release = 1'b0;
        entry_count   = {COUNT_W{1'b0}};
        for (er = 0; er < READ_PORTS; er = er + 1) begin
          if (release_en[er] && (release_addr[ADDR_W*er+:ADDR_W] == g[ADDR_W-1:0])) begin
            entry_release = 1'b1;
            entry_count   = entry_count + release_count[COUNT_W*er+:COUNT_W];
          end
        end
        free_set[g] = entry_release && (reader_count[g] == entry_count);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reader_count[g] <= {COUNT_W{1'b0}};
        end else if (entry_alloc) begin
          reader_count[g] <= claim_count;
        end else if (entry_release) begin
          reader_count[g] <= reader_count[g] - entry_count;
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

endmodule
