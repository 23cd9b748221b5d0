// Credit-based shapers of one port

module wts_tas_cbs (
    clk,
    rst_n,
    idle_slope,
    class_max_sdu,
    gate_open,
    backlog,
    charge_valid,
    charge_tc,
    charge_len,
    charge_ct,
    port_rst,
    shaper_ok
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam [WTS_TAS_CREDIT_W-1:0] CREDIT_ZERO = {WTS_TAS_CREDIT_W{1'b0}};
  localparam [WTS_TAS_CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(WTS_TAS_CREDIT_W - 1) {1'b1}}};
  localparam [WTS_TAS_CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(WTS_TAS_CREDIT_W - 1) {1'b0}}};
  localparam [WTS_TAS_WIRE_W-1:0] MIN_FRAME = WTS_MIN_FRAME[WTS_TAS_WIRE_W-1:0];
  localparam [WTS_TAS_WIRE_W-1:0] FCS_BYTES = WTS_TAS_FCS_BYTES[WTS_TAS_WIRE_W-1:0];
  localparam [WTS_TAS_WIRE_W-1:0] WIRE_OVERHEAD = WTS_TAS_WIRE_OVERHEAD[WTS_TAS_WIRE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [WTS_NUM_TC*WTS_TAS_SLOPE_W-1:0] idle_slope;
  input wire [WTS_NUM_TC*WTS_LEN_W-1:0] class_max_sdu;
  input wire [WTS_NUM_TC-1:0] gate_open;
  input wire [WTS_NUM_TC-1:0] backlog;
  input wire charge_valid;
  input wire [WTS_TC_W-1:0] charge_tc;
  input wire [WTS_LEN_W-1:0] charge_len;
  input wire charge_ct;
  input wire port_rst;
  output wire [WTS_NUM_TC-1:0] shaper_ok;

  reg [WTS_TAS_CREDIT_W-1:0] cbs_credit_q[0:WTS_NUM_TC-1];
  reg cbs_charge_valid_s2;
  reg [WTS_TC_W-1:0] cbs_charge_tc_s2;
  reg [WTS_TAS_WIRE_W-1:0] cbs_charge_wire_s2;
  reg cbs_charge_valid_s3;
  reg [WTS_TC_W-1:0] cbs_charge_tc_s3;
  reg [WTS_TAS_CREDIT_W-1:0] cbs_charge_delta_s3;
  reg [WTS_NUM_TC-1:0] cbs_ok;
  genvar c;

  // Add with saturation at the credit range
  function [WTS_TAS_CREDIT_W-1:0] credit_add;
    input [WTS_TAS_CREDIT_W-1:0] credit;
    input [WTS_TAS_CREDIT_W-1:0] delta;
    reg [WTS_TAS_CREDIT_W:0] sum;
    begin
      sum = {credit[WTS_TAS_CREDIT_W-1], credit} + {delta[WTS_TAS_CREDIT_W-1], delta};
      if (sum[WTS_TAS_CREDIT_W] != sum[WTS_TAS_CREDIT_W-1]) begin
        credit_add = sum[WTS_TAS_CREDIT_W] ? CREDIT_MIN : CREDIT_MAX;
      end else begin
        credit_add = sum[WTS_TAS_CREDIT_W-1:0];
      end
    end
  endfunction

  // Length charged for the granted frame
  wire [WTS_LEN_W-1:0] charge_sdu = class_max_sdu[charge_tc*WTS_LEN_W+:WTS_LEN_W];
  wire [WTS_LEN_W-1:0] charge_stored_len =
      !charge_ct ? charge_len :
      (charge_sdu != {WTS_LEN_W{1'b0}}) ? charge_sdu : WTS_TAS_CT_CHARGE_LEN;

  // Bytes on the wire, padded to the minimum frame
  wire [WTS_TAS_WIRE_W-1:0] charge_frame = {1'b0, charge_stored_len} + FCS_BYTES;
  wire [WTS_TAS_WIRE_W-1:0] charge_wire =
      ((charge_frame < MIN_FRAME) ? MIN_FRAME : charge_frame) + WIRE_OVERHEAD;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbs_charge_valid_s2 <= 1'b0;
      cbs_charge_tc_s2 <= {WTS_TC_W{1'b0}};
      cbs_charge_wire_s2 <= {WTS_TAS_WIRE_W{1'b0}};
    end else begin
      cbs_charge_valid_s2 <= charge_valid;
      cbs_charge_tc_s2 <= charge_tc;
      cbs_charge_wire_s2 <= charge_wire;
    end
  end

  // Idle slope of the cycle minus the frame, applied one cycle later
  wire [WTS_TAS_CREDIT_W-1:0] charge_idle_s2 = {
    {(WTS_TAS_CREDIT_W - WTS_TAS_SLOPE_W) {1'b0}},
    idle_slope[cbs_charge_tc_s2*WTS_TAS_SLOPE_W+:WTS_TAS_SLOPE_W]
  };
  wire [WTS_TAS_CREDIT_W-1:0] charge_bytes_s2 = {
    {(WTS_TAS_CREDIT_W - WTS_TAS_WIRE_W - WTS_TAS_CREDIT_FRAC_W) {1'b0}},
    cbs_charge_wire_s2,
    {WTS_TAS_CREDIT_FRAC_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbs_charge_valid_s3 <= 1'b0;
      cbs_charge_tc_s3 <= {WTS_TC_W{1'b0}};
      cbs_charge_delta_s3 <= CREDIT_ZERO;
    end else begin
      cbs_charge_valid_s3 <= cbs_charge_valid_s2;
      cbs_charge_tc_s3 <= cbs_charge_tc_s2;
      cbs_charge_delta_s3 <= charge_idle_s2 - charge_bytes_s2;
    end
  end

  // Per-class credit
  generate
    for (c = 0; c < WTS_NUM_TC; c = c + 1) begin : g_class
      localparam [WTS_TC_W-1:0] CLASS = c;
      wire [WTS_TAS_SLOPE_W-1:0] slope = idle_slope[c*WTS_TAS_SLOPE_W+:WTS_TAS_SLOPE_W];
      wire [WTS_TAS_CREDIT_W-1:0] credit = cbs_credit_q[c];
      wire credit_negative = credit[WTS_TAS_CREDIT_W-1];
      wire [WTS_TAS_CREDIT_W-1:0] credit_idle = credit_add(
          credit, {{(WTS_TAS_CREDIT_W - WTS_TAS_SLOPE_W) {1'b0}}, slope}
      );
      wire charge_here = cbs_charge_valid_s3 && (cbs_charge_tc_s3 == CLASS);
      wire enabled = (slope != {WTS_TAS_SLOPE_W{1'b0}}) && !port_rst;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cbs_credit_q[c] <= CREDIT_ZERO;
        end else if (!enabled) begin
          cbs_credit_q[c] <= CREDIT_ZERO;
        end else if (charge_here) begin
          cbs_credit_q[c] <= credit_add(credit, cbs_charge_delta_s3);
        end else if (!gate_open[c]) begin
          cbs_credit_q[c] <= credit;
        end else if (backlog[c]) begin
          cbs_credit_q[c] <= credit_idle;
        end else if (!credit_negative || !credit_idle[WTS_TAS_CREDIT_W-1]) begin
          // Return to zero without a backlog, from above or from below
          cbs_credit_q[c] <= CREDIT_ZERO;
        end else begin
          cbs_credit_q[c] <= credit_idle;
        end
      end

      always @(*) begin
        cbs_ok[c] = (slope == {WTS_TAS_SLOPE_W{1'b0}}) || !credit_negative;
      end
    end
  endgenerate

  assign shaper_ok = cbs_ok;

endmodule
