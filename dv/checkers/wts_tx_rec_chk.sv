// Egress timestamp record store checker

module wts_tx_rec_chk #(
    parameter int NUM_STREAMS = 24,
    parameter int ENTRIES = 120,
    parameter int ADDR_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic [ADDR_W-1:0] alloc_index,
    input logic [NUM_STREAMS-1:0] push_claim,
    input logic [NUM_STREAMS-1:0] stream_req,
    input logic [NUM_STREAMS-1:0] stream_grant,
    input logic stamp_req,
    input logic read_en,
    input logic [ADDR_W-1:0] read_addr,
    input logic [ENTRIES-1:0] free_map,
    input logic [ENTRIES-1:0] free_set
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count the readers of every entry beside the RTL
  int readers[ENTRIES];
  logic [ENTRIES-1:0] live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      for (int e = 0; e < ENTRIES; e++) readers[e] <= 0;
    end else begin
      if (read_en) begin
        if (!live[read_addr]) begin
          $error("wts_tx_rec: record %0d read while free", read_addr);
        end
        readers[read_addr] <= readers[read_addr] - 1;
        if (readers[read_addr] == 1) begin
          if (!free_set[read_addr]) $error("wts_tx_rec: record %0d not freed after its last reader", read_addr);
          live[read_addr] <= 1'b0;
        end else if (free_set[read_addr]) begin
          $error("wts_tx_rec: record %0d freed with %0d readers left", read_addr,
                 readers[read_addr] - 1);
        end
      end
      if (alloc) begin
        if (live[alloc_index]) $error("wts_tx_rec: record %0d allocated while in use", alloc_index);
        live[alloc_index] <= 1'b1;
        readers[alloc_index] <= $countones(push_claim);
      end
    end
  end

  a_free_read :
  assert property ((free_set & ~((ENTRIES)'(read_en) << read_addr)) == '0)
  else $error("wts_tx_rec: a record freed without a read");

  a_free_live :
  assert property ((free_set & free_map) == '0 && (free_map & live) == '0)
  else $error("wts_tx_rec: a record freed twice or in use on the free map");

  a_alloc_free :
  assert property (alloc |-> free_map[alloc_index])
  else $error("wts_tx_rec: no free record to allocate");

  a_grant :
  assert property ((stream_grant & ~stream_req) == '0 && $onehot0(stream_grant) &&
                   (!stamp_req || stream_grant == '0))
  else $error("wts_tx_rec: read grant %h for requests %h", stream_grant, stream_req);

endmodule

bind wts_tx_rec wts_tx_rec_chk #(
    .NUM_STREAMS(NUM_STREAMS),
    .ENTRIES(ENTRIES),
    .ADDR_W(ADDR_W)
) u_wts_tx_rec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc(alloc),
    .alloc_index(alloc_index),
    .push_claim(push_claim),
    .stream_req(stream_req),
    .stream_grant(stream_grant),
    .stamp_req(stamp_req),
    .read_en(read_en),
    .read_addr(read_addr),
    .free_map(free_map),
    .free_set(free_set)
);
