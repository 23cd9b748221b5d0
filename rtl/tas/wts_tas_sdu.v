// Window limit of the operational maximum SDU

module wts_tas_sdu (
    clk,
    rst_n,
    speed,
    window,
    limit
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer CLASSES = WTS_NUM_TC;
  localparam integer WINDOW_W = WTS_TAS_WINDOW_W;
  localparam integer SCALED_W = WINDOW_W + 3;
  localparam [SCALED_W-1:0] OVERHEAD = {{(SCALED_W - 12) {1'b0}}, WTS_TAS_WINDOW_OVERHEAD};
  localparam [SCALED_W-1:0] SDU_MAX = {{(SCALED_W - WTS_LEN_W) {1'b0}}, WTS_TAS_WINDOW_SDU_MAX};
  localparam [WINDOW_W-1:0] START_NS = WTS_TAS_WINDOW_START_NS[WINDOW_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [WTS_SPEED_W-1:0] speed;
  input wire [CLASSES*WINDOW_W-1:0] window;
  output wire [CLASSES*WTS_LEN_W-1:0] limit;

  reg [WINDOW_W-1:0] usable;
  reg [SCALED_W-1:0] scaled;
  reg [SCALED_W-1:0] bytes;
  reg [WTS_LEN_W-1:0] sdu;
  reg [CLASSES*WTS_LEN_W-1:0] sdu_window;
  reg [CLASSES*WTS_LEN_W-1:0] limit_q;
  integer tc;

  // Convert ns to wire bytes as the guard band does, then take off the
  // overhead and the edits. A window of 0 has no limit.
  always @(*) begin
    for (tc = 0; tc < CLASSES; tc = tc + 1) begin
      usable = (window[tc*WINDOW_W+:WINDOW_W] > START_NS) ?
          window[tc*WINDOW_W+:WINDOW_W] - START_NS : {WINDOW_W{1'b0}};
      scaled = {1'b0, usable, 2'b00} + {3'b000, usable};
      case (speed)
        WTS_SPEED_1G: bytes = {3'b000, usable} >> 3;
        WTS_SPEED_2G5: bytes = scaled >> 4;
        WTS_SPEED_5G: bytes = scaled >> 3;
        default: bytes = scaled >> 2;
      endcase
      if (bytes <= OVERHEAD) begin
        sdu = {{(WTS_LEN_W - 1) {1'b0}}, 1'b1};
      end else if (bytes - OVERHEAD >= SDU_MAX) begin
        sdu = WTS_TAS_WINDOW_SDU_MAX;
      end else begin
        sdu = bytes[WTS_LEN_W-1:0] - OVERHEAD[WTS_LEN_W-1:0];
      end
      sdu_window[tc*WTS_LEN_W+:WTS_LEN_W] =
          (window[tc*WINDOW_W+:WINDOW_W] == {WINDOW_W{1'b0}}) ? {WTS_LEN_W{1'b0}} : sdu;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= {CLASSES * WTS_LEN_W{1'b0}};
    end else begin
      limit_q <= sdu_window;
    end
  end

  assign limit = limit_q;

endmodule
