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
    stamp_ts,
    stamp_ts_resid
);

  `include "wts_defs.vh"
  `include "wts_ptp.vh"
  `include "wts_rx.vh"

  localparam integer PART_W = WTS_ADDEND_W + 4;
  localparam integer PRODUCT_W = WTS_ADDEND_W + WTS_SUBCYCLE_W;
  localparam integer HALF_W = WTS_RESID_W / 2;

  input wire clk;
  input wire rst_n;
  input wire stamp_launch;
  input wire [WTS_SUBCYCLE_W-1:0] stamp_offset;
  input wire [WTS_ADDEND_W-1:0] stamp_addend;
  input wire [31:0] stamp_latency;
  input wire [WTS_TIME_W-1:0] stamp_time;
  input wire [WTS_RESID_W-1:0] stamp_resid;
  output wire stamp_valid;
  output wire [WTS_TIME_W-1:0] stamp_ts;
  output wire [WTS_RESID_W-1:0] stamp_ts_resid;

  reg [WTS_RX_STAMP_LATENCY-1:0] stamp_valid_pipe;
  reg [PART_W-1:0] stamp_part_lo_s1;
  reg [PART_W-1:0] stamp_part_hi_s1;
  reg [31:0] stamp_latency_s1;
  reg [WTS_RESID_W-1:0] stamp_amount_s2;
  reg [HALF_W-1:0] stamp_resid_frac_s3;
  reg stamp_resid_carry_s3;
  reg [HALF_W-1:0] stamp_resid_ns_s3;
  reg [HALF_W-1:0] stamp_amount_ns_s3;
  reg [WTS_RESID_W-1:0] stamp_resid_s4;
  reg [WTS_RESID_W-1:0] stamp_resid_s5;
  reg [WTS_RESID_W-1:0] stamp_resid_s6;

  // The low product bits fall away in the truncating shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product = {{(PRODUCT_W - PART_W) {1'b0}}, stamp_part_lo_s1}
      + {stamp_part_hi_s1, 4'b0000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WTS_RESID_W-1:0] latency_ext = {16'h0000, stamp_latency_s1, 16'h0000};
  wire [WTS_RESID_W-1:0] shifted = {{(WTS_RESID_W - PRODUCT_W + 8) {1'b0}}, product[PRODUCT_W-1:8]};
  wire [HALF_W:0] resid_frac_sum = {1'b0, stamp_resid[HALF_W-1:0]}
      + {1'b0, stamp_amount_s2[HALF_W-1:0]};

  // Track launches through the fixed-depth pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid_pipe <= {WTS_RX_STAMP_LATENCY{1'b0}};
    end else begin
      stamp_valid_pipe <= {stamp_valid_pipe[WTS_RX_STAMP_LATENCY-2:0], stamp_launch};
    end
  end

  // Multiply offset halves by the addend
  always @(posedge clk) begin
    stamp_part_lo_s1 <= stamp_offset[3:0] * stamp_addend;
    stamp_part_hi_s1 <= stamp_offset[7:4] * stamp_addend;
    stamp_latency_s1 <= stamp_latency;
  end

  // Sum, truncate and subtract the latency
  always @(posedge clk) begin
    stamp_amount_s2 <= shifted - latency_ext;
  end

  // Add the amount to the residence value
  always @(posedge clk) begin
    stamp_resid_frac_s3 <= resid_frac_sum[HALF_W-1:0];
    stamp_resid_carry_s3 <= resid_frac_sum[HALF_W];
    stamp_resid_ns_s3 <= stamp_resid[WTS_RESID_W-1:HALF_W];
    stamp_amount_ns_s3 <= stamp_amount_s2[WTS_RESID_W-1:HALF_W];
    stamp_resid_s4 <= {
      stamp_resid_ns_s3 + stamp_amount_ns_s3 + {{(HALF_W - 1) {1'b0}}, stamp_resid_carry_s3},
      stamp_resid_frac_s3
    };
    stamp_resid_s5 <= stamp_resid_s4;
    stamp_resid_s6 <= stamp_resid_s5;
  end

  wts_ptp_time_add u_time_add (
      .clk(clk),
      .time_in(stamp_time),
      .amount(stamp_amount_s2),
      .time_out(stamp_ts)
  );

  assign stamp_valid = stamp_valid_pipe[WTS_RX_STAMP_LATENCY-1];
  assign stamp_ts_resid = stamp_resid_s6;

endmodule
