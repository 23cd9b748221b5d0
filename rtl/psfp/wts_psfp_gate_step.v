// Stream gate time step detector

module wts_psfp_gate_step (
    clk,
    rst_n,
    ptp_lead_time,
    step_next,
    step_seen,
    step_time
);

  `include "wts_defs.vh"
  `include "wts_psfp.vh"

  localparam integer TW = WTS_SGATE_TIME_W;
  localparam integer NSW = WTS_SGATE_NS_W;
  localparam integer SECW = WTS_SGATE_SEC_W;
  localparam integer DIFF_W = NSW + 1;
  localparam [DIFF_W-1:0] STEP_MAX = {1'b0, WTS_SGATE_STEP_MAX_NS};
  localparam [DIFF_W-1:0] WRAP_DIFF = {DIFF_W{1'b0}} - {1'b0, WTS_SGATE_NS_PER_SEC};
  // Two compare stages come first, and the last stage marks the step cycle
  localparam integer LINE = WTS_PTP_LEAD - 2;

  input wire clk;
  input wire rst_n;
  input wire [WTS_TIME_W-1:0] ptp_lead_time;
  output wire step_next;
  output wire step_seen;
  output reg [TW-1:0] step_time;

  wire [TW-1:0] lead = {ptp_lead_time[WTS_TIME_SEC_LSB+:SECW], ptp_lead_time[WTS_TIME_NS_LSB+:NSW]};
  wire unused_lead = &{
    1'b0, ptp_lead_time[WTS_TIME_NS_LSB+NSW+:2], ptp_lead_time[WTS_TIME_FRAC_W-1:0]
  };

  reg [TW-1:0] prev_q;
  reg same_sec_q;
  reg next_sec_q;
  reg [DIFF_W-1:0] ns_diff_q;
  reg jump_q;
  reg [LINE-1:0] line_q;

  // Compare with the lead time of the cycle before
  wire [SECW-1:0] lead_sec = lead[NSW+:SECW];
  wire [SECW-1:0] prev_sec = prev_q[NSW+:SECW];
  wire in_second = same_sec_q && !ns_diff_q[DIFF_W-1] && (ns_diff_q <= STEP_MAX);
  wire over_second = next_sec_q && (ns_diff_q >= WRAP_DIFF) && (ns_diff_q <= WRAP_DIFF + STEP_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= {TW{1'b0}};
      same_sec_q <= 1'b1;
      next_sec_q <= 1'b0;
      ns_diff_q <= {DIFF_W{1'b0}};
      jump_q <= 1'b0;
      line_q <= {LINE{1'b0}};
    end else begin
      prev_q <= lead;
      same_sec_q <= (lead_sec == prev_sec);
      next_sec_q <= (lead_sec - 1'b1 == prev_sec);
      ns_diff_q <= {1'b0, lead[NSW-1:0]} - {1'b0, prev_q[NSW-1:0]};
      jump_q <= !in_second && !over_second;
      line_q <= {line_q[LINE-2:0], jump_q};
    end
  end

  // Request time of the re-anchor, the lead time of the step cycle
  always @(posedge clk) begin
    if (step_seen) begin
      step_time <= lead;
    end
  end

  assign step_next = line_q[LINE-2];
  assign step_seen = line_q[LINE-1];

endmodule
