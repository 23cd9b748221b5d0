// Transmission selection guard band checker

module wts_tas_chk #(
    parameter int NUM_PORTS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [111:0] ptp_time,
    input logic ptp_step,
    input logic [NUM_PORTS*8*11-1:0] qm_head_len,
    input logic [NUM_PORTS*8-1:0] qm_head_ct,
    input logic [NUM_PORTS*8*11-1:0] csr_class_max_sdu,
    input logic [NUM_PORTS*2-1:0] csr_port_speed,
    input logic [NUM_PORTS-1:0] csr_port_rst,
    input logic [2*NUM_PORTS-1:0] tas_deq_req,
    input logic [2*NUM_PORTS*3-1:0] tas_deq_tc,
    input logic [2*NUM_PORTS-1:0] tas_deq_drop,
    input logic [NUM_PORTS*8-1:0] tas_gate_state,
    input logic [NUM_PORTS-1:0] guard_active,
    input logic [NUM_PORTS-1:0] change_req,
    input logic [NUM_PORTS-1:0] admin_enable
);

  localparam longint START_PS = 100000;
  localparam longint BYTE_PS[4] = '{8000, 3200, 1600, 800};

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Latest end of a guarded express frame per port and class, in ps
  longint deadline[NUM_PORTS][8];
  logic [NUM_PORTS*8-1:0] overrun;
  logic [2*NUM_PORTS-1:0] req_prev;
  longint now_prev;
  logic [NUM_PORTS*8*11-1:0] len_prev;
  logic [NUM_PORTS*8-1:0] ct_prev;
  logic [NUM_PORTS*8*11-1:0] sdu_prev;
  logic [NUM_PORTS*2-1:0] speed_prev;
  logic [NUM_PORTS-1:0] guard_prev;
  logic [47:0] seconds_prev;

  // The seconds wrap from 2^48 - 1 to 0 moves the time back like a step
  wire seconds_wrap = seconds_prev == '1 && ptp_time[111:64] == '0;

  function automatic longint wire_bytes(int len);
    return ((len + 4 < 64) ? 64 : len + 4) + 20;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) for (int tc = 0; tc < 8; tc++) deadline[p][tc] <= 0;
      req_prev <= '0;
      now_prev <= 0;
      guard_prev <= '0;
      seconds_prev <= '0;
    end else begin
      automatic longint now = longint'(ptp_time[111:64]) * 1000000000 + longint'(ptp_time[63:32]);
      req_prev <= tas_deq_req;
      now_prev <= now;
      len_prev <= qm_head_len;
      ct_prev <= qm_head_ct;
      sdu_prev <= csr_class_max_sdu;
      speed_prev <= csr_port_speed;
      guard_prev <= guard_active;
      seconds_prev <= ptp_time[111:64];
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Forget frames whose schedule changed after their decision
        if (ptp_step || seconds_wrap || change_req[p] || !admin_enable[p]) begin
          for (int tc = 0; tc < 8; tc++) deadline[p][tc] <= 0;
        end else if (tas_deq_req[2*p] && !req_prev[2*p] && !tas_deq_drop[2*p] && !csr_port_rst[p]
                     && guard_prev[p]) begin
          // The decision cycle is the one before the request
          automatic int tc = int'(tas_deq_tc[2*p*3+:3]);
          automatic int q = p * 8 + tc;
          automatic int sdu = int'(sdu_prev[q*11+:11]);
          automatic int len = int'(len_prev[q*11+:11]);
          if (ct_prev[q]) len = (sdu != 0) ? sdu : 1996;
          deadline[p][tc] <= now_prev * 1000 + START_PS +
              wire_bytes(len) * BYTE_PS[speed_prev[p*2+:2]];
        end
      end
    end
  end

  always_comb begin
    automatic longint now = longint'(ptp_time[111:64]) * 1000000000 + longint'(ptp_time[63:32]);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int tc = 0; tc < 8; tc++) begin
        overrun[p*8+tc] = (now * 1000 < deadline[p][tc]) && !tas_gate_state[p*8+tc] &&
            !seconds_wrap;
      end
    end
  end

  a_express_fits :
  assert property (overrun == '0)
  else $error("wts_tas: express frame still sending when its gate closed, port/class %b", overrun);

endmodule

bind wts_tas wts_tas_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_tas_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ptp_time(ptp_time),
    .ptp_step(ptp_step),
    .qm_head_len(qm_head_len),
    .qm_head_ct(qm_head_ct),
    .csr_class_max_sdu(csr_class_max_sdu),
    .csr_port_speed(csr_port_speed),
    .csr_port_rst(csr_port_rst),
    .tas_deq_req(tas_deq_req),
    .tas_deq_tc(tas_deq_tc),
    .tas_deq_drop(tas_deq_drop),
    .tas_gate_state(tas_gate_state),
    .guard_active(tas_guard_active),
    .change_req(change_req),
    .admin_enable(admin_enable)
);
