// rx top checker

module wts_rx_chk #(
    parameter int NUM_PORTS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic csr_init_done,
    input logic [NUM_PORTS-1:0] csr_port_rst,
    input logic [NUM_PORTS-1:0] rx_e_tready,
    input logic [NUM_PORTS-1:0] rx_p_tready
);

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
    .rx_p_tready(rx_p_tready)
);
