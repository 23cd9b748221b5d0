// rx timestamp pipeline

module wts_rx_stamp (
    clk,
    rst_n,
    stamp_launch,
    stamp_offset,
    stamp_addend,
    stamp_latency,
    stamp_time,
    stamp_resid,
    stamp_valid,
    stamp_resid_valid,
    stamp_ts,
    stamp_ts_resid
);

  `include "wts_defs.vh"
  `include "wts_ptp.vh"
  `include "wts_rx.vh"

  localparam integer LATENCY_W = 32;
  localparam integer LATENCY_FRAC_W = 16;
  localparam integer LATENCY_LSB = WTS_SUBCYCLE_W + WTS_TIME_FRAC_W - LATENCY_FRAC_W;
  localparam integer SUM_W = LATENCY_LSB + LATENCY_W + 1;
  localparam integer LOW_W = LATENCY_LSB;
  localparam integer HIGH_W = SUM_W - LOW_W;
  localparam integer AMOUNT_W = SUM_W - WTS_SUBCYCLE_W;
  localparam integer HALF_W = WTS_RESID_W / 2;

  input wire clk;
  input wire rst_n;
  input wire stamp_launch;
  input wire [WTS_SUBCYCLE_W-1:0] stamp_offset;
  input wire [WTS_ADDEND_W-1:0] stamp_addend;
  input wire [LATENCY_W-1:0] stamp_latency;
  input wire [WTS_TIME_W-1:0] stamp_time;
  input wire [WTS_RESID_W-1:0] stamp_resid;
  output wire stamp_valid;
  output wire stamp_resid_valid;
  output wire [WTS_TIME_W-1:0] stamp_ts;
  output wire [WTS_RESID_W-1:0] stamp_ts_resid;

  // Sum and carry rows of three addends
  function [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] first;
    input [SUM_W-1:0] second;
    input [SUM_W-1:0] third;
    reg [SUM_W-2:0] majority;
    begin
      majority = (first[SUM_W-2:0] & second[SUM_W-2:0]) | (first[SUM_W-2:0] & third[SUM_W-2:0]) |
          (second[SUM_W-2:0] & third[SUM_W-2:0]);
      compress = {majority, 1'b0, first ^ second ^ third};
    end
  endfunction

  reg [WTS_RX_STAMP_LATENCY-1:0] stamp_valid_pipe;
  reg [HIGH_W-1:0] stamp_sum_hi_s1;
  reg [HIGH_W-1:0] stamp_carry_hi_s1;
  reg [LOW_W-WTS_SUBCYCLE_W-1:0] stamp_low_s1;
  reg stamp_low_carry_s1;
  reg [WTS_RESID_W-1:0] stamp_amount_s2;
  reg [HALF_W-1:0] stamp_resid_frac_s3;
  reg stamp_resid_carry_s3;
  reg [HALF_W-1:0] stamp_resid_ns_s3;
  reg [HALF_W-1:0] stamp_amount_ns_s3;
  reg [WTS_RESID_W-1:0] stamp_resid_s4;

  // Track launches through the fixed-depth pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid_pipe <= {WTS_RX_STAMP_LATENCY{1'b0}};
    end else begin
      stamp_valid_pipe <= {stamp_valid_pipe[WTS_RX_STAMP_LATENCY-2:0], stamp_launch};
    end
  end

  // Partial products and the negated latency, in units of 2^-8 of the product
  wire [SUM_W*(WTS_SUBCYCLE_W+1)-1:0] rows;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WTS_SUBCYCLE_W; bit_index = bit_index + 1) begin : g_row
      wire [SUM_W-1:0] addend = {{(SUM_W - WTS_ADDEND_W) {1'b0}}, stamp_addend};
      assign rows[bit_index*SUM_W+:SUM_W] = stamp_offset[bit_index] ? addend << bit_index :
          {SUM_W{1'b0}};
    end
  endgenerate

  assign rows[WTS_SUBCYCLE_W*SUM_W+:SUM_W] = ~{1'b0, stamp_latency, {LATENCY_LSB{1'b0}}};

  // Reduce nine rows to two
  wire [2*SUM_W-1:0] level1_a = compress(rows[0+:SUM_W], rows[SUM_W+:SUM_W], rows[2*SUM_W+:SUM_W]);
  wire [2*SUM_W-1:0] level1_b = compress(
      rows[3*SUM_W+:SUM_W], rows[4*SUM_W+:SUM_W], rows[5*SUM_W+:SUM_W]
  );
  wire [2*SUM_W-1:0] level1_c = compress(
      rows[6*SUM_W+:SUM_W], rows[7*SUM_W+:SUM_W], rows[8*SUM_W+:SUM_W]
  );
  wire [2*SUM_W-1:0] level2_a = compress(
      level1_a[0+:SUM_W], level1_a[SUM_W+:SUM_W], level1_b[0+:SUM_W]
  );
  wire [2*SUM_W-1:0] level2_b = compress(
      level1_b[SUM_W+:SUM_W], level1_c[0+:SUM_W], level1_c[SUM_W+:SUM_W]
  );
  wire [2*SUM_W-1:0] level3 = compress(
      level2_a[0+:SUM_W], level2_a[SUM_W+:SUM_W], level2_b[0+:SUM_W]
  );
  wire [2*SUM_W-1:0] level4 = compress(
      level3[0+:SUM_W], level3[SUM_W+:SUM_W], level2_b[SUM_W+:SUM_W]
  );

  // The +1 that completes the negated latency goes into the carry row's free
  // low bit.
  wire [SUM_W-1:0] sum_row = level4[0+:SUM_W];
  wire [SUM_W-1:0] carry_row = level4[SUM_W+:SUM_W] | {{(SUM_W - 1) {1'b0}}, 1'b1};

  // The low bits below the truncating shift only give their carry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W:0] low_sum = {1'b0, sum_row[LOW_W-1:0]} + {1'b0, carry_row[LOW_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Add the low bits of both rows
  always @(posedge clk) begin
    stamp_sum_hi_s1 <= sum_row[SUM_W-1:LOW_W];
    stamp_carry_hi_s1 <= carry_row[SUM_W-1:LOW_W];
    stamp_low_s1 <= low_sum[LOW_W-1:WTS_SUBCYCLE_W];
    stamp_low_carry_s1 <= low_sum[LOW_W];
  end

  // Add the high bits and sign-extend the amount
  wire [HIGH_W-1:0] high_sum = stamp_sum_hi_s1 + stamp_carry_hi_s1 +
      {{(HIGH_W - 1) {1'b0}}, stamp_low_carry_s1};
  wire [AMOUNT_W-1:0] amount = {high_sum, stamp_low_s1};

  always @(posedge clk) begin
    stamp_amount_s2 <= {{(WTS_RESID_W - AMOUNT_W) {amount[AMOUNT_W-1]}}, amount};
  end

  // Add the amount to the residence value
  wire [HALF_W:0] resid_frac_sum = {1'b0, stamp_resid[HALF_W-1:0]}
      + {1'b0, stamp_amount_s2[HALF_W-1:0]};

  always @(posedge clk) begin
    stamp_resid_frac_s3 <= resid_frac_sum[HALF_W-1:0];
    stamp_resid_carry_s3 <= resid_frac_sum[HALF_W];
    stamp_resid_ns_s3 <= stamp_resid[WTS_RESID_W-1:HALF_W];
    stamp_amount_ns_s3 <= stamp_amount_s2[WTS_RESID_W-1:HALF_W];
    stamp_resid_s4 <= {
      stamp_resid_ns_s3 + stamp_amount_ns_s3 + {{(HALF_W - 1) {1'b0}}, stamp_resid_carry_s3},
      stamp_resid_frac_s3
    };
  end

  wts_ptp_time_add u_time_add (
      .clk(clk),
      .time_in(stamp_time),
      .amount(stamp_amount_s2),
      .time_out(stamp_ts)
  );

  // The residence value is ready two cycles before the time
  assign stamp_valid = stamp_valid_pipe[WTS_RX_STAMP_LATENCY-1];
  assign stamp_resid_valid = stamp_valid_pipe[WTS_RX_STAMP_LATENCY-3];
  assign stamp_ts_resid = stamp_resid_s4;

endmodule
