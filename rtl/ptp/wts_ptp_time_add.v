// Time plus signed offset

module wts_ptp_time_add (
    clk,
    time_in,
    amount,
    time_out
);

  `include "wts_defs.vh"

  localparam integer NS_SUM_W = WTS_TIME_NS_W + 2;
  localparam [NS_SUM_W-1:0] NS_PER_SEC = {2'b00, WTS_NS_PER_SEC[31:0]};

  input wire clk;
  input wire [WTS_TIME_W-1:0] time_in;
  input wire [WTS_RESID_W-1:0] amount;
  output wire [WTS_TIME_W-1:0] time_out;

  reg [WTS_TIME_SEC_W-1:0] tadd_sec_s1;
  reg [WTS_TIME_NS_W-1:0] tadd_ns_s1;
  reg [WTS_TIME_NS_W-1:0] tadd_amount_ns_s1;
  reg [WTS_TIME_FRAC_W-1:0] tadd_frac_s1;
  reg tadd_carry_s1;

  reg [WTS_TIME_SEC_W-1:0] tadd_sec_s2;
  reg [NS_SUM_W-1:0] tadd_ns_s2;
  reg [WTS_TIME_FRAC_W-1:0] tadd_frac_s2;

  reg [WTS_TIME_SEC_W-1:0] tadd_sec_s3;
  reg [WTS_TIME_NS_W-1:0] tadd_ns_s3;
  reg [WTS_TIME_FRAC_W-1:0] tadd_frac_s3;
  reg [1:0] tadd_adjust_s3;

  reg [WTS_TIME_W-1:0] tadd_time_s4;

  wire [WTS_TIME_FRAC_W:0] frac_sum = {1'b0, time_in[WTS_TIME_FRAC_LSB+:WTS_TIME_FRAC_W]}
      + {1'b0, amount[WTS_TIME_FRAC_W-1:0]};
  wire [NS_SUM_W-1:0] ns_sum = {2'b00, tadd_ns_s1}
      + {{2{tadd_amount_ns_s1[WTS_TIME_NS_W-1]}}, tadd_amount_ns_s1}
      + {{(NS_SUM_W - 1) {1'b0}}, tadd_carry_s1};
  wire [NS_SUM_W-1:0] ns_minus = tadd_ns_s2 - NS_PER_SEC;
  // The sum after a borrow always fits the nanosecond field
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NS_SUM_W-1:0] ns_plus = tadd_ns_s2 + NS_PER_SEC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ns_negative = tadd_ns_s2[NS_SUM_W-1];
  wire ns_over = !ns_minus[NS_SUM_W-1];

  // Add fractions
  always @(posedge clk) begin
    tadd_sec_s1 <= time_in[WTS_TIME_SEC_LSB+:WTS_TIME_SEC_W];
    tadd_ns_s1 <= time_in[WTS_TIME_NS_LSB+:WTS_TIME_NS_W];
    tadd_amount_ns_s1 <= amount[WTS_RESID_W-1:WTS_TIME_FRAC_W];
    tadd_frac_s1 <= frac_sum[WTS_TIME_FRAC_W-1:0];
    tadd_carry_s1 <= frac_sum[WTS_TIME_FRAC_W];
  end

  // Add nanoseconds with the fraction carry
  always @(posedge clk) begin
    tadd_sec_s2  <= tadd_sec_s1;
    tadd_ns_s2   <= ns_sum;
    tadd_frac_s2 <= tadd_frac_s1;
  end

  // Wrap nanoseconds into one second
  always @(posedge clk) begin
    tadd_sec_s3  <= tadd_sec_s2;
    tadd_frac_s3 <= tadd_frac_s2;
    if (ns_negative) begin
      tadd_ns_s3 <= ns_plus[WTS_TIME_NS_W-1:0];
      tadd_adjust_s3 <= 2'b11;
    end else if (ns_over) begin
      tadd_ns_s3 <= ns_minus[WTS_TIME_NS_W-1:0];
      tadd_adjust_s3 <= 2'b01;
    end else begin
      tadd_ns_s3 <= tadd_ns_s2[WTS_TIME_NS_W-1:0];
      tadd_adjust_s3 <= 2'b00;
    end
  end

  // Carry or borrow into seconds
  always @(posedge clk) begin
    tadd_time_s4 <= {
      tadd_sec_s3 + {{(WTS_TIME_SEC_W - 1) {tadd_adjust_s3[1]}}, tadd_adjust_s3[0]},
      tadd_ns_s3,
      tadd_frac_s3
    };
  end

  assign time_out = tadd_time_s4;

endmodule
