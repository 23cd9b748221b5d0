// Egress beat store bank checker

module wts_tx_bank_chk #(
    parameter int NUM_STREAMS = 24,
    parameter int ENTRIES = 288,
    parameter int ADDR_W = 9,
    parameter int READ_PORTS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic alloc_ok,
    input logic [ADDR_W-1:0] alloc_index,
    input logic [NUM_STREAMS-1:0] claim,
    input logic [NUM_STREAMS-1:0] fetch_req,
    input logic [2*NUM_STREAMS-1:0] fetch_urgency,
    input logic [NUM_STREAMS-1:0] fetch_grant,
    input logic [READ_PORTS-1:0] read_en,
    input logic [ADDR_W*READ_PORTS-1:0] read_addr,
    input logic [NUM_STREAMS*READ_PORTS-1:0] read_share,
    input logic [ENTRIES-1:0] free_map,
    input logic [ENTRIES-1:0] free_set
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reader mask of every entry, kept beside the RTL's reader counts. The
  // read ports of one cycle may read the same entry for different streams.
  // The model drops the readers at the grant, and the RTL releases the
  // entry one cycle later.
  logic [NUM_STREAMS-1:0] readers[ENTRIES];
  logic [ENTRIES-1:0] live;
  logic [NUM_STREAMS-1:0] entry_grant[ENTRIES];
  logic [ENTRIES-1:0] entry_read;
  logic [ENTRIES-1:0] last_read;
  logic [ENTRIES-1:0] release_due;
  logic [ENTRIES-1:0] read_before;

  always_comb begin
    entry_read = '0;
    for (int e = 0; e < ENTRIES; e++) entry_grant[e] = '0;
    for (int r = 0; r < READ_PORTS; r++) begin
      if (read_en[r]) begin
        entry_read[read_addr[ADDR_W*r+:ADDR_W]] = 1'b1;
        entry_grant[read_addr[ADDR_W*r+:ADDR_W]] |= read_share[NUM_STREAMS*r+:NUM_STREAMS];
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      last_read[e] = entry_read[e] && ((readers[e] & ~entry_grant[e]) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      release_due <= '0;
      read_before <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        readers[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_read[e]) begin
          if (!live[e]) begin
            $error("wts_tx_bank: streams %h read entry %0d, which is free", entry_grant[e], e);
          end else if ((entry_grant[e] & ~readers[e]) != '0) begin
            $error("wts_tx_bank: streams %h read entry %0d, whose readers are %h", entry_grant[e],
                   e, readers[e]);
          end
          readers[e] <= readers[e] & ~entry_grant[e];
          if (last_read[e]) begin
            live[e] <= 1'b0;
          end
        end
        if (release_due[e] && !free_set[e]) begin
          $error("wts_tx_bank: entry %0d not freed the cycle after its last read", e);
        end else if (!release_due[e] && free_set[e]) begin
          $error("wts_tx_bank: entry %0d freed with readers %h left", e, readers[e]);
        end
      end
      release_due <= last_read;
      read_before <= entry_read;
      if (alloc) begin
        if (live[alloc_index]) begin
          $error("wts_tx_bank: entry %0d allocated while in use", alloc_index);
        end
        live[alloc_index] <= 1'b1;
        readers[alloc_index] <= claim;
      end
    end
  end

  // Frees only come from the last readers' reads, one per read port
  a_free_read :
  assert property ((free_set & ~read_before) == '0 && $countones(free_set) <= READ_PORTS)
  else $error("wts_tx_bank: %0d entries freed in one cycle", $countones(free_set));

  // Release exactly one cycle after the last read, never before
  a_free_delay :
  assert property (free_set == release_due && (free_set & last_read) == '0)
  else $error("wts_tx_bank: entries %h freed, %h due", free_set, release_due);

  a_alloc_release :
  assert property (alloc |-> !release_due[alloc_index] && !free_set[alloc_index])
  else $error("wts_tx_bank: entry %0d allocated while its release is pending", alloc_index);

  a_free_live :
  assert property ((free_set & free_map) == '0)
  else $error("wts_tx_bank: an entry freed twice");

  a_free_map :
  assert property ((free_map & live) == '0)
  else $error("wts_tx_bank: an entry in use is on the free map");

  // Cover one read for several streams and a free on it
  c_shared_read :
  cover property (read_en != '0 && $countones(fetch_grant) > 1);

  c_shared_free :
  cover property (read_en != '0 && $countones(fetch_grant) > 1 && free_set != '0);

  // Allocation and the read port
  a_alloc_ok :
  assert property (alloc |-> alloc_ok && free_map[alloc_index])
  else $error("wts_tx_bank: no free entry to allocate");

  a_grant_request :
  assert property ((fetch_grant & ~fetch_req) == '0 && ((read_en != '0) == (fetch_grant != '0)))
  else $error("wts_tx_bank: read grant %h for requests %h", fetch_grant, fetch_req);

  // The most urgent request of each read port's streams wins
  int top_urgency[READ_PORTS];
  int granted_urgency[READ_PORTS];

  always_comb begin
    for (int r = 0; r < READ_PORTS; r++) begin
      top_urgency[r] = -1;
      granted_urgency[r] = -1;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if ((s / 2) % READ_PORTS == r) begin
          if (fetch_req[s] && int'(fetch_urgency[2*s+:2]) > top_urgency[r]) begin
            top_urgency[r] = int'(fetch_urgency[2*s+:2]);
          end
          if (read_share[NUM_STREAMS*r+s] && int'(fetch_urgency[2*s+:2]) > granted_urgency[r]) begin
            granted_urgency[r] = int'(fetch_urgency[2*s+:2]);
          end
        end
      end
    end
  end

  for (genvar r = 0; r < READ_PORTS; r++) begin : g_port
    a_grant_urgency :
    assert property (top_urgency[r] >= 0 |-> granted_urgency[r] == top_urgency[r])
    else $error("wts_tx_bank: read port %0d granted at urgency %0d while %0d waits", r,
                granted_urgency[r], top_urgency[r]);
  end

endmodule

bind wts_tx_bank wts_tx_bank_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .ENTRIES(ENTRIES),
    .ADDR_W(ADDR_W),
    .READ_PORTS(READ_PORTS)
) u_wts_tx_bank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_ok(alloc_ok),
    .alloc_index(alloc_index),
    .claim(claim),
    .fetch_req(fetch_req),
    .fetch_urgency(fetch_urgency),
    .fetch_grant(fetch_grant),
    .read_en(read_en),
    .read_addr(read_addr),
    .read_share(read_share),
    .free_map(free_map),
    .free_set(free_set)
);
