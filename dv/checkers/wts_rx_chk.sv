// rx top checker

module wts_rx_chk #(
    parameter int NUM_PORTS   = 12,
    parameter int NUM_STREAMS = 2 * NUM_PORTS
) (
    input logic clk,
    input logic rst_n,
    input logic csr_init_done,
    input logic [NUM_PORTS-1:0] csr_port_rst,
    input logic [NUM_PORTS-1:0] rx_e_tready,
    input logic [NUM_PORTS-1:0] rx_p_tready,
    input logic [NUM_STREAMS-1:0] stamp_req,
    input logic [NUM_STREAMS-1:0] stamp_grant,
    input logic [NUM_STREAMS-1:0] stamp_done
);

  localparam logic [NUM_STREAMS-1:0] EXPRESS = {(NUM_STREAMS / 2) {2'b01}};

  a_stamp_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stamp_grant));
  a_stamp_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (stamp_grant & ~stamp_req) == '0);
  a_stamp_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) stamp_req != '0 |-> stamp_grant != '0);
  a_stamp_express_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stamp_req & EXPRESS) != '0 |-> (stamp_grant & ~EXPRESS) == '0);
  a_stamp_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stamp_done));


  a_tready_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      csr_init_done
  ) |-> rx_e_tready == '0 && rx_p_tready == '0);
  a_tready_in_port_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ((csr_port_rst | $past(
      csr_port_rst
  )) & (rx_e_tready | rx_p_tready)) == '0);
  a_tready_in_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      csr_init_done
  ) |-> (rx_e_tready | csr_port_rst | $past(
      csr_port_rst
  )) == '1);

endmodule

bind wts_rx wts_rx_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_init_done(csr_init_done),
    .csr_port_rst(csr_port_rst),
    .rx_e_tready(rx_e_tready),
    .rx_p_tready(rx_p_tready),
    .stamp_req(stamp_req),
    .stamp_grant(stamp_grant),
    .stamp_done(stamp_done)
);
