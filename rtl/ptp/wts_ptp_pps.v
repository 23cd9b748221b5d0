// Periodic output

module wts_ptp_pps (
    clk,
    rst_n,
    pps_enable,
    pps_load,
    pps_wave,
    pps_start_sec,
    pps_start_ns,
    pps_period,
    pps_width,
    lead_time,
    pps_out,
    pps_irq
);

  `include "wts_defs.vh"
  `include "wts_ptp.vh"

  localparam integer SEC_W = WTS_TIME_SEC_W;
  localparam integer NS_W = WTS_TIME_NS_W;
  localparam [NS_W:0] NS_PER_SEC = {1'b0, WTS_NS_PER_SEC[NS_W-1:0]};

  input wire clk;
  input wire rst_n;
  input wire pps_enable;
  input wire pps_load;
  input wire pps_wave;
  input wire [SEC_W-1:0] pps_start_sec;
  input wire [NS_W-1:0] pps_start_ns;
  input wire [NS_W-1:0] pps_period;
  input wire [NS_W-1:0] pps_width;
  // The fraction of the lead time never decides an edge, because every
  // scheduled time has a zero fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TIME_W-1:0] lead_time;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pps_out;
  output wire pps_irq;

  // Schedule state
  reg [SEC_W-1:0] pps_target_sec;
  reg [NS_W-1:0] pps_target_ns;
  reg [SEC_W-1:0] pps_rise_sec;
  reg [NS_W-1:0] pps_rise_ns;
  reg pps_target_rise;
  reg [1:0] pps_holdoff;

  // Next target, two stages behind the schedule state
  reg [SEC_W-1:0] next_sec_s1;
  reg [SEC_W-1:0] next_sec_plus_s1;
  reg [NS_W:0] next_ns_s1;
  reg [SEC_W-1:0] next_sec_s2;
  reg [NS_W-1:0] next_ns_s2;

  // Compare stage
  reg cmp_sec_gt_s1;
  reg cmp_sec_eq_s1;
  reg cmp_ns_ge_s1;

  // Edge delay line to the distributed time
  reg [WTS_PPS_EDGE_DELAY-1:0] edge_rise_pipe;
  reg [WTS_PPS_EDGE_DELAY-1:0] edge_fall_pipe;
  reg out_level;
  reg out_irq;

  // Add the width after a rise and the period after a fall
  wire [NS_W-1:0] pps_high = pps_wave ? {1'b0, pps_period[NS_W-1:1]} : pps_width;
  wire [SEC_W-1:0] base_sec = pps_target_rise ? pps_target_sec : pps_rise_sec;
  wire [NS_W-1:0] base_ns = pps_target_rise ? pps_target_ns : pps_rise_ns;
  wire [NS_W-1:0] base_step = pps_target_rise ? pps_high : pps_period;

  always @(posedge clk) begin
    next_sec_s1 <= base_sec;
    next_sec_plus_s1 <= base_sec + 1'b1;
    next_ns_s1 <= {1'b0, base_ns} + {1'b0, base_step};
  end

  // Wrap the nanoseconds into the next second
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NS_W:0] next_ns_wrapped = next_ns_s1 - NS_PER_SEC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire next_wrap = (next_ns_s1 >= NS_PER_SEC);

  always @(posedge clk) begin
    next_sec_s2 <= next_wrap ? next_sec_plus_s1 : next_sec_s1;
    next_ns_s2  <= next_wrap ? next_ns_wrapped[NS_W-1:0] : next_ns_s1[NS_W-1:0];
  end

  // Compare the lead time with the target
  wire [SEC_W-1:0] lead_sec = lead_time[WTS_TIME_SEC_LSB+:SEC_W];
  wire [ NS_W-1:0] lead_ns = lead_time[WTS_TIME_NS_LSB+:NS_W];

  always @(posedge clk) begin
    cmp_sec_gt_s1 <= (lead_sec > pps_target_sec);
    cmp_sec_eq_s1 <= (lead_sec == pps_target_sec);
    cmp_ns_ge_s1  <= (lead_ns >= pps_target_ns);
  end

  wire reached = cmp_sec_gt_s1 || (cmp_sec_eq_s1 && cmp_ns_ge_s1);
  wire fire = pps_enable && !pps_load && (pps_holdoff == 2'd0) && reached;

  // Advance the schedule on every edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_target_sec <= {SEC_W{1'b0}};
      pps_target_ns <= {NS_W{1'b0}};
      pps_rise_sec <= {SEC_W{1'b0}};
      pps_rise_ns <= {NS_W{1'b0}};
      pps_target_rise <= 1'b1;
      pps_holdoff <= 2'd0;
    end else if (pps_load) begin
      pps_target_sec <= pps_start_sec;
      pps_target_ns <= pps_start_ns;
      pps_target_rise <= 1'b1;
      pps_holdoff <= WTS_PPS_HOLDOFF;
    end else if (fire) begin
      if (pps_target_rise) begin
        pps_rise_sec <= pps_target_sec;
        pps_rise_ns  <= pps_target_ns;
      end
      pps_target_sec <= next_sec_s2;
      pps_target_ns <= next_ns_s2;
      pps_target_rise <= !pps_target_rise;
      pps_holdoff <= WTS_PPS_HOLDOFF;
    end else if (pps_holdoff != 2'd0) begin
      pps_holdoff <= pps_holdoff - 1'b1;
    end
  end

  // Delay each edge to the cycle the distributed time reaches it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_rise_pipe <= {WTS_PPS_EDGE_DELAY{1'b0}};
      edge_fall_pipe <= {WTS_PPS_EDGE_DELAY{1'b0}};
      out_level <= 1'b0;
      out_irq <= 1'b0;
    end else if (!pps_enable) begin
      edge_rise_pipe <= {WTS_PPS_EDGE_DELAY{1'b0}};
      edge_fall_pipe <= {WTS_PPS_EDGE_DELAY{1'b0}};
      out_level <= 1'b0;
      out_irq <= 1'b0;
    end else begin
      edge_rise_pipe <= {edge_rise_pipe[WTS_PPS_EDGE_DELAY-2:0], fire && pps_target_rise};
      edge_fall_pipe <= {edge_fall_pipe[WTS_PPS_EDGE_DELAY-2:0], fire && !pps_target_rise};
      out_irq <= edge_rise_pipe[WTS_PPS_EDGE_DELAY-1];
      if (edge_rise_pipe[WTS_PPS_EDGE_DELAY-1]) begin
        out_level <= 1'b1;
      end else if (edge_fall_pipe[WTS_PPS_EDGE_DELAY-1]) begin
        out_level <= 1'b0;
      end
    end
  end

  assign pps_out = out_level;
  assign pps_irq = out_irq;

endmodule
