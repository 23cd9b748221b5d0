// rx staging write checker

module wts_rx_write_chk #(
    parameter int NUM_STREAMS = 24
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_STREAMS-1:0] wr_req,
    input logic [NUM_STREAMS-1:0] wr_urgent,
    input logic [NUM_STREAMS-1:0] wr_grant,
    input logic beat_ram_wr_en,
    input logic hdr_ram_wr_en
);

  localparam logic [NUM_STREAMS-1:0] EXPRESS = {(NUM_STREAMS / 2) {2'b01}};

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_grant & ~wr_req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req != '0 |-> wr_grant != '0);
  a_urgent_requests :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_urgent & ~wr_req) == '0);
  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_urgent != '0 |-> (wr_grant & wr_urgent) != '0);
  a_express_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_urgent == '0 && (wr_req & EXPRESS) != '0 |-> (wr_grant & ~EXPRESS) == '0);
  a_write_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ram_wr_en == (wr_grant != '0));
  a_header_write_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_ram_wr_en |-> beat_ram_wr_en);

endmodule

bind wts_rx_write wts_rx_write_chk #(
    .NUM_STREAMS(NUM_STREAMS)
) u_wts_rx_write_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_req(wr_req),
    .wr_urgent(wr_urgent),
    .wr_grant(wr_grant),
    .beat_ram_wr_en(beat_ram_wr_en),
    .hdr_ram_wr_en(hdr_ram_wr_en)
);
