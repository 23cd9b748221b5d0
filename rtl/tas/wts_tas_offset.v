// Schedule time to offset

module wts_tas_offset (
    clk,
    rst_n,
    time_full,
    lead_time,
    lead_off_prev,
    off,
    valid,
    near
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer OFF_W = WTS_TAS_OFF_W;
  localparam integer NS_W = WTS_TAS_NS_W;
  localparam integer SEC_W = WTS_TAS_SEC_W;
  localparam integer SEC_LSB = WTS_TAS_NS_W;
  localparam integer SMALL_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [WTS_TAS_TIME_W-1:0] time_full;
  input wire [WTS_TAS_TIME_W-1:0] lead_time;
  input wire [OFF_W-1:0] lead_off_prev;
  output wire [OFF_W-1:0] off;
  output wire valid;
  output wire near;

  reg sec_ok_s1;
  reg [SMALL_W-1:0] sec_small_s1;
  reg [NS_W:0] ns_diff_s1;
  reg valid_s2;
  reg near_s2;
  reg [OFF_W-1:0] off_s2;
  reg [OFF_W-1:0] sec_ns;
  reg signed [63:0] sec_wide;
  integer sec;

  // Split the distance into whole seconds and nanoseconds
  wire [SEC_W-1:0] sec_diff = time_full[SEC_LSB+:SEC_W] - lead_time[SEC_LSB+:SEC_W];
  wire [NS_W:0] ns_diff = {1'b0, time_full[NS_W-1:0]} - {1'b0, lead_time[NS_W-1:0]};
  wire sec_ok = (sec_diff[SEC_W-1:SMALL_W-1] == {(SEC_W - SMALL_W + 1) {1'b0}}) ||
      (&sec_diff[SEC_W-1:SMALL_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_ok_s1 <= 1'b0;
    end else begin
      sec_ok_s1 <= sec_ok;
    end
  end

  always @(posedge clk) begin
    sec_small_s1 <= sec_diff[SMALL_W-1:0];
    ns_diff_s1   <= ns_diff;
  end

  // Look up the seconds in ns, from -16 to 15 s
  always @(*) begin
    sec_ns = {OFF_W{1'b0}};
    for (sec = -16; sec < 16; sec = sec + 1) begin
      sec_wide = {{32{sec[31]}}, sec};
      sec_wide = sec_wide * 64'sd1000000000;
      if (sec_small_s1 == sec[SMALL_W-1:0]) begin
        sec_ns = sec_wide[OFF_W-1:0];
      end
    end
  end

  // The offset of the lead time of the cycle before matches the stage 1 time
  wire [OFF_W-1:0] ns_wide = {{(OFF_W - NS_W - 1) {ns_diff_s1[NS_W]}}, ns_diff_s1};
  wire [OFF_W-1:0] distance = sec_ns + ns_wide;
  wire distance_near = distance[OFF_W-1] ||
      (distance[OFF_W-2:WTS_TAS_NEAR_W] == {(OFF_W - 1 - WTS_TAS_NEAR_W) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      near_s2  <= 1'b0;
    end else begin
      valid_s2 <= sec_ok_s1;
      near_s2  <= sec_ok_s1 && distance_near;
    end
  end

  always @(posedge clk) begin
    off_s2 <= lead_off_prev + sec_ns + ns_wide;
  end

  assign off   = off_s2;
  assign valid = valid_s2;
  assign near  = near_s2;

endmodule
