// Preemption control checker

module wts_pre_chk #(
    parameter int NUM_PORTS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] csr_port_preempt_en,
    input logic [NUM_PORTS*8-1:0] csr_port_preempt_class,
    input logic [NUM_PORTS*2-1:0] mac_verify_status,
    input logic [NUM_PORTS-1:0] tas_gate_hold,
    input logic [NUM_PORTS-1:0] csr_port_rst,
    input logic [NUM_PORTS*8-1:0] pre_tc_pmac,
    input logic [NUM_PORTS-1:0] pre_active,
    input logic [NUM_PORTS-1:0] mac_hold_req
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [NUM_PORTS-1:0] active;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      active[p] = csr_port_preempt_en[p] &&
          (mac_verify_status[p*2+:2] == 2'd0 || mac_verify_status[p*2+:2] == 2'd2);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_class_map :
    assert property (##1 pre_tc_pmac[p*8+:8] == ($past(
        csr_port_preempt_class[p*8+:8]
    ) & {8{$past(
        active[p]
    )}}))
    else $error("wts_pre: port %0d class map %b", p, pre_tc_pmac[p*8+:8]);
  end

  a_active :
  assert property (##1 pre_active == $past(active))
  else $error("wts_pre: active %b", pre_active);

  a_hold :
  assert property (##1 mac_hold_req == $past(active & tas_gate_hold & ~csr_port_rst))
  else $error("wts_pre: hold request %b", mac_hold_req);

  c_hold_request :
  cover property (|mac_hold_req);

endmodule

bind wts_pre wts_pre_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_pre_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_port_preempt_en(csr_port_preempt_en),
    .csr_port_preempt_class(csr_port_preempt_class),
    .mac_verify_status(mac_verify_status),
    .tas_gate_hold(tas_gate_hold),
    .csr_port_rst(csr_port_rst),
    .pre_tc_pmac(pre_tc_pmac),
    .pre_active(pre_active),
    .mac_hold_req(mac_hold_req)
);
