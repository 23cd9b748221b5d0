// Guard band of one port

module wts_tas_guard (
    clk,
    rst_n,
    now_off,
    speed,
    guard_on,
    never_close,
    close_valid,
    close_report,
    guard_active,
    room_ok,
    room_limit
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer CLASSES = WTS_NUM_TC;
  localparam integer CLOSE_W = WTS_TAS_CLOSE_W;
  localparam integer REPORT_W = WTS_TAS_REPORT_W;
  localparam integer BUDGET_W = WTS_TAS_BUDGET_W;
  localparam integer SCALED_W = BUDGET_W + 3;
  localparam integer ROOM_W = WTS_TAS_ROOM_W;
  localparam [CLOSE_W-1:0] START_NS = WTS_TAS_START_NS[CLOSE_W-1:0];
  localparam [BUDGET_W-1:0] BUDGET_MAX = {BUDGET_W{1'b1}};
  localparam [ROOM_W-1:0] ROOM_MAX = {ROOM_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [CLOSE_W-1:0] now_off;
  input wire [WTS_SPEED_W-1:0] speed;
  input wire guard_on;
  input wire [CLASSES-1:0] never_close;
  input wire close_valid;
  input wire [CLASSES*REPORT_W-1:0] close_report;
  output wire guard_active;
  output wire [CLASSES-1:0] room_ok;
  output wire [CLASSES*ROOM_W-1:0] room_limit;

  // Stage 1: distance of every class's close from the start time. A close
  // that is not flagged lies within the horizon, so the low bits give it.
  reg [CLASSES*CLOSE_W-1:0] diff_s1;
  reg [CLASSES-1:0] past_s1;
  reg [CLASSES-1:0] beyond_s1;
  reg close_valid_s1;
  reg [CLASSES-1:0] close_never_s1;
  reg guard_on_s1;

  // Stage 2: budget in ns
  reg [CLASSES*BUDGET_W-1:0] budget_s2;
  reg close_valid_s2;
  reg [CLASSES-1:0] close_never_s2;
  reg guard_on_s2;

  // Stage 3: wire bytes that fit
  reg [CLASSES*ROOM_W-1:0] room_s3;
  reg close_valid_s3;
  reg [CLASSES-1:0] close_never_s3;
  reg guard_on_s3;

  // Stage 4: length limit per class
  reg [CLASSES-1:0] room_ok_s4;
  reg [CLASSES*ROOM_W-1:0] room_limit_s4;
  reg guard_on_s4;

  reg [CLASSES*BUDGET_W-1:0] budget;
  reg [CLASSES*ROOM_W-1:0] room;
  reg [CLASSES*ROOM_W-1:0] room_pick;
  reg [SCALED_W-1:0] scaled;
  reg [SCALED_W-1:0] bytes;
  integer tc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_on_s1 <= 1'b0;
      close_valid_s1 <= 1'b0;
    end else begin
      guard_on_s1 <= guard_on;
      close_valid_s1 <= close_valid;
    end
  end

  always @(posedge clk) begin
    close_never_s1 <= never_close;
    for (tc = 0; tc < CLASSES; tc = tc + 1) begin
      diff_s1[tc*CLOSE_W+:CLOSE_W] <= close_report[tc*REPORT_W+:CLOSE_W] - now_off - START_NS;
      past_s1[tc] <= close_report[tc*REPORT_W+WTS_TAS_REPORT_PAST];
      beyond_s1[tc] <= close_report[tc*REPORT_W+WTS_TAS_REPORT_BEYOND];
    end
  end

  // Subtract the start latency and saturate to the budget range
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_on_s2 <= 1'b0;
      close_valid_s2 <= 1'b0;
    end else begin
      guard_on_s2 <= guard_on_s1;
      close_valid_s2 <= close_valid_s1;
    end
  end

  always @(*) begin
    for (tc = 0; tc < CLASSES; tc = tc + 1) begin
      if (beyond_s1[tc]) begin
        budget[tc*BUDGET_W+:BUDGET_W] = BUDGET_MAX;
      end else if (past_s1[tc] || diff_s1[tc*CLOSE_W+CLOSE_W-1]) begin
        budget[tc*BUDGET_W+:BUDGET_W] = {BUDGET_W{1'b0}};
      end else if (|diff_s1[tc*CLOSE_W+BUDGET_W+:CLOSE_W-1-BUDGET_W]) begin
        budget[tc*BUDGET_W+:BUDGET_W] = BUDGET_MAX;
      end else begin
        budget[tc*BUDGET_W+:BUDGET_W] = diff_s1[tc*CLOSE_W+:BUDGET_W];
      end
    end
  end

  always @(posedge clk) begin
    close_never_s2 <= close_never_s1;
    budget_s2 <= budget;
  end

  // Convert ns to wire bytes: 8 ns a byte at 1 Gb/s, else 5/16, 5/8, 5/4 bytes a ns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_on_s3 <= 1'b0;
      close_valid_s3 <= 1'b0;
    end else begin
      guard_on_s3 <= guard_on_s2;
      close_valid_s3 <= close_valid_s2;
    end
  end

  always @(*) begin
    for (tc = 0; tc < CLASSES; tc = tc + 1) begin
      scaled = {1'b0, budget_s2[tc*BUDGET_W+:BUDGET_W], 2'b00} +
          {3'b000, budget_s2[tc*BUDGET_W+:BUDGET_W]};
      case (speed)
        WTS_SPEED_1G: bytes = {3'b000, budget_s2[tc*BUDGET_W+:BUDGET_W]} >> 3;
        WTS_SPEED_2G5: bytes = scaled >> 4;
        WTS_SPEED_5G: bytes = scaled >> 3;
        default: bytes = scaled >> 2;
      endcase
      room[tc*ROOM_W+:ROOM_W] = (|bytes[SCALED_W-1:ROOM_W]) ? ROOM_MAX : bytes[ROOM_W-1:0];
    end
  end

  always @(posedge clk) begin
    close_never_s3 <= close_never_s2;
    room_s3 <= room;
  end

  // A class open in every entry has no limit. Take off the frame overhead.
  always @(*) begin
    for (tc = 0; tc < CLASSES; tc = tc + 1) begin
      room_pick[tc*ROOM_W+:ROOM_W] = close_never_s3[tc] ? ROOM_MAX : room_s3[tc*ROOM_W+:ROOM_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_on_s4 <= 1'b0;
      room_ok_s4  <= {CLASSES{1'b0}};
    end else begin
      guard_on_s4 <= guard_on_s3;
      for (tc = 0; tc < CLASSES; tc = tc + 1) begin
        room_ok_s4[tc] <= close_valid_s3 &&
            (room_pick[tc*ROOM_W+:ROOM_W] >= WTS_TAS_GUARD_MIN_WIRE);
      end
    end
  end

  always @(posedge clk) begin
    for (tc = 0; tc < CLASSES; tc = tc + 1) begin
      room_limit_s4[tc*ROOM_W+:ROOM_W] <= room_pick[tc*ROOM_W+:ROOM_W] - WTS_TAS_GUARD_OVERHEAD;
    end
  end

  assign guard_active = guard_on_s4;
  assign room_ok = room_ok_s4;
  assign room_limit = room_limit_s4;

endmodule
