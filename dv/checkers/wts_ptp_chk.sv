// ptp checker

module wts_ptp_chk (
    input logic clk,
    input logic rst_n,
    input logic csr_reg_valid,
    input logic csr_reg_sel,
    input logic ptp_reg_ack,
    input logic ptp_reg_err,
    input logic [111:0] ptp_time,
    input logic [111:0] ptp_lead_time,
    input logic ptp_step,
    input logic ptp_lead_step,
    input logic ptp_pps_out,
    input logic ptp_irq_pps
);

  int cycles_out_of_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < 16) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  a_ack_follows_request: assert property (@(posedge clk) disable iff (!rst_n)
      cycles_out_of_reset > 0 && csr_reg_valid && csr_reg_sel |=> ptp_reg_ack);
  a_ack_only_after_request: assert property (@(posedge clk) disable iff (!rst_n)
      cycles_out_of_reset > 1 && ptp_reg_ack |-> $past(csr_reg_valid && csr_reg_sel));
  a_err_with_ack: assert property (@(posedge clk) disable iff (!rst_n)
      ptp_reg_err |-> ptp_reg_ack);
  a_ns_below_second: assert property (@(posedge clk) disable iff (!rst_n)
      ptp_lead_time[63:32] < 32'd1_000_000_000);
  a_lead_runs_ahead: assert property (@(posedge clk) disable iff (!rst_n)
      cycles_out_of_reset > 9 |-> ptp_time == $past(ptp_lead_time, 8));
  // The seconds wrap from 2^48 - 1 to 0 is the only fall outside a step
  a_time_advances: assert property (@(posedge clk) disable iff (!rst_n)
      cycles_out_of_reset > 9 && !ptp_step && !($past(&ptp_time[111:64]) && ptp_time[111:64] == '0)
      |-> ptp_time[111:32] >= $past(ptp_time[111:32]));
  a_step_follows_lead: assert property (@(posedge clk) disable iff (!rst_n)
      cycles_out_of_reset > 9 |-> ptp_step == $past(ptp_lead_step, 8));
  a_pps_irq_on_rise: assert property (@(posedge clk) disable iff (!rst_n)
      ptp_irq_pps |-> ptp_pps_out && !$past(ptp_pps_out));

endmodule

bind wts_ptp wts_ptp_chk u_wts_ptp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .csr_reg_valid(csr_reg_valid),
    .csr_reg_sel(csr_reg_sel),
    .ptp_reg_ack(ptp_reg_ack),
    .ptp_reg_err(ptp_reg_err),
    .ptp_time(ptp_time),
    .ptp_lead_time(ptp_lead_time),
    .ptp_step(ptp_step),
    .ptp_lead_step(ptp_lead_step),
    .ptp_pps_out(ptp_pps_out),
    .ptp_irq_pps(ptp_irq_pps)
);
