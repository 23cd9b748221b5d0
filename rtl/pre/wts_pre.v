// Preemption control

module wts_pre (
    clk,
    rst_n,
    csr_port_preempt_en,
    csr_port_preempt_class,
    mac_verify_status,
    tas_gate_hold,
    tx_stream_busy,
    csr_port_rst,
    pre_tc_pmac,
    pre_active,
    mac_hold_req
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_pre.vh"

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] csr_port_preempt_en;
  input wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_preempt_class;
  input wire [NUM_PORTS * WTS_VERIFY_W-1:0] mac_verify_status;
  input wire [NUM_PORTS-1:0] tas_gate_hold;
  // Frame boundaries are enforced where the map is applied, in tas
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2 * NUM_PORTS-1:0] tx_stream_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_PORTS-1:0] csr_port_rst;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] pre_tc_pmac;
  output wire [NUM_PORTS-1:0] pre_active;
  output wire [NUM_PORTS-1:0] mac_hold_req;

  reg [NUM_PORTS*WTS_NUM_TC-1:0] pre_tc_pmac_q;
  reg [NUM_PORTS-1:0] pre_active_q;
  reg [NUM_PORTS-1:0] pre_hold_q;
  reg [NUM_PORTS-1:0] pre_active_c;
  integer port;

  // Preemption is active when enabled and verification has not failed
  always @(*) begin
    for (port = 0; port < NUM_PORTS; port = port + 1) begin
      pre_active_c[port] = csr_port_preempt_en[port] &&
          ((mac_verify_status[port*WTS_VERIFY_W+:WTS_VERIFY_W] == WTS_VERIFY_DISABLED) ||
           (mac_verify_status[port*WTS_VERIFY_W+:WTS_VERIFY_W] == WTS_VERIFY_SUCCEEDED));
    end
  end

  // Register class map, status and hold request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_tc_pmac_q <= {NUM_PORTS * WTS_NUM_TC{WTS_PRE_CLASS_EXPRESS}};
      pre_active_q <= {NUM_PORTS{1'b0}};
      pre_hold_q <= {NUM_PORTS{1'b0}};
    end else begin
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        pre_tc_pmac_q[port*WTS_NUM_TC+:WTS_NUM_TC] <=
            {WTS_NUM_TC{pre_active_c[port]}} & csr_port_preempt_class[port*WTS_NUM_TC+:WTS_NUM_TC];
      end
      pre_active_q <= pre_active_c;
      pre_hold_q   <= pre_active_c & tas_gate_hold & ~csr_port_rst;
    end
  end

  assign pre_tc_pmac  = pre_tc_pmac_q;
  assign pre_active   = pre_active_q;
  assign mac_hold_req = pre_hold_q;

endmodule
