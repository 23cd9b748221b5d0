// Switch-level invariants

module wts_system_chk #(
    parameter int NUM_PORTS = 12,
    parameter int NUM_CELLS = 8192
) (
    input logic clk,
    input logic rst_n,
    input logic [13:0] bm_free_count,
    input logic [13:0] bm_used_count,
    input logic [13:0] bm_inflight_count,
    input logic csr_init_done,
    input logic [NUM_PORTS-1:0] csr_port_rst,
    input logic [NUM_PORTS-1:0] rx_e_tready,
    input logic [NUM_PORTS-1:0] rx_p_tready,
    input logic [NUM_PORTS-1:0] tx_e_tvalid,
    input logic [NUM_PORTS-1:0] tx_p_tvalid,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready
);

  // Cell conservation in every cycle out of reset
  a_cells_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      15'(bm_free_count) + 15'(bm_used_count) + 15'(bm_inflight_count) == 15'(NUM_CELLS))
  else
    $error("cells: free %0d + used %0d + in flight %0d != %0d", bm_free_count, bm_used_count,
           bm_inflight_count, NUM_CELLS);

  // Nothing is accepted or offered by logic in core reset
  a_core_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      rx_e_tready == '0 && rx_p_tready == '0 && tx_e_tvalid == '0 && tx_p_tvalid == '0 &&
      !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("port active during core reset");

  // Receive stays closed until the sweeps are done
  a_init_rx_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !csr_init_done |-> rx_e_tready == '0 && rx_p_tready == '0)
  else $error("rx ready before initialization is done");

  // A port in reset neither accepts nor offers a word
  a_port_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rx_e_tready | rx_p_tready | tx_e_tvalid | tx_p_tvalid) & csr_port_rst) == '0)
  else
    $error("port in reset is active: in reset %03x, rx ready %03x %03x, tx valid %03x %03x",
           csr_port_rst, rx_e_tready, rx_p_tready, tx_e_tvalid, tx_p_tvalid);

endmodule

bind wts_top wts_system_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
) u_system_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bm_free_count(bm_free_count),
    .bm_used_count(bm_used_count),
    .bm_inflight_count(bm_inflight_count),
    .csr_init_done(csr_init_done),
    .csr_port_rst(csr_port_rst),
    .rx_e_tready(rx_e_tready),
    .rx_p_tready(rx_p_tready),
    .tx_e_tvalid(tx_e_tvalid),
    .tx_p_tvalid(tx_p_tvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready)
);
