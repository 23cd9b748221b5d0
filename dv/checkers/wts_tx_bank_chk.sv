// Egress beat store bank checker

module wts_tx_bank_chk #(
    parameter int NUM_STREAMS = 24,
    parameter int ENTRIES = 288,
    parameter int ADDR_W = 9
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
    input logic read_en,
    input logic [ADDR_W-1:0] read_addr,
    input logic [ENTRIES-1:0] free_map,
    input logic [ENTRIES-1:0] free_set
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reader mask of every entry, kept beside the RTL's reader counts
  logic [NUM_STREAMS-1:0] readers[ENTRIES];
  logic [ENTRIES-1:0] live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        readers[e] <= '0;
      end
    end else begin
      if (read_en) begin
        if (!live[read_addr]) begin
          $error("wts_tx_bank: streams %h read entry %0d, which is free", fetch_grant, read_addr);
        end else if ((fetch_grant & ~readers[read_addr]) != '0) begin
          $error("wts_tx_bank: streams %h read entry %0d, whose readers are %h", fetch_grant,
                 read_addr, readers[read_addr]);
        end
        readers[read_addr] <= readers[read_addr] & ~fetch_grant;
        if ((readers[read_addr] & ~fetch_grant) == '0) begin
          if (!free_set[read_addr]) begin
            $error("wts_tx_bank: entry %0d not freed after its last readers %h", read_addr,
                   fetch_grant);
          end
          live[read_addr] <= 1'b0;
        end else if (free_set[read_addr]) begin
          $error("wts_tx_bank: entry %0d freed with readers %h left", read_addr,
                 readers[read_addr] & ~fetch_grant);
        end
      end
      if (alloc) begin
        if (live[alloc_index]) begin
          $error("wts_tx_bank: entry %0d allocated while in use", alloc_index);
        end
        live[alloc_index] <= 1'b1;
        readers[alloc_index] <= claim;
      end
    end
  end

  // Frees only come from the last reader's read
  a_free_once :
  assert property ($onehot0(free_set))
  else $error("wts_tx_bank: %0d entries freed in one cycle", $countones(free_set));

  a_free_live :
  assert property ((free_set & free_map) == '0)
  else $error("wts_tx_bank: an entry freed twice");

  a_free_map :
  assert property ((free_map & live) == '0)
  else $error("wts_tx_bank: an entry in use is on the free map");

  // Cover one read for several streams and a free on it
  c_shared_read :
  cover property (read_en && $countones(fetch_grant) > 1);

  c_shared_free :
  cover property (read_en && $countones(fetch_grant) > 1 && free_set != '0);

  // Allocation and the read port
  a_alloc_ok :
  assert property (alloc |-> alloc_ok && free_map[alloc_index])
  else $error("wts_tx_bank: no free entry to allocate");

  a_grant_request :
  assert property ((fetch_grant & ~fetch_req) == '0 && (read_en == (fetch_grant != '0)))
  else $error("wts_tx_bank: read grant %h for requests %h", fetch_grant, fetch_req);

  // The most urgent request wins
  int top_urgency;
  int granted_urgency;

  always_comb begin
    top_urgency = -1;
    granted_urgency = -1;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (fetch_req[s] && int'(fetch_urgency[2*s+:2]) > top_urgency) begin
        top_urgency = int'(fetch_urgency[2*s+:2]);
      end
      if (fetch_grant[s] && int'(fetch_urgency[2*s+:2]) > granted_urgency) begin
        granted_urgency = int'(fetch_urgency[2*s+:2]);
      end
    end
  end

  a_grant_urgency :
  assert property (top_urgency >= 0 |-> granted_urgency == top_urgency)
  else $error("wts_tx_bank: read granted at urgency %0d while %0d waits", granted_urgency,
              top_urgency);

endmodule

bind wts_tx_bank wts_tx_bank_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .ENTRIES(ENTRIES),
    .ADDR_W(ADDR_W)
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
    .free_map(free_map),
    .free_set(free_set)
);
