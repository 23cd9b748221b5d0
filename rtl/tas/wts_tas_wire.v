// Express bytes held by the MAC

module wts_tas_wire (
    clk,
    rst_n,
    time_step,
    speed,
    mac_accept,
    mac_last,
    mac_keep,
    held_bytes
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer FRAC_W = WTS_TAS_HELD_FRAC_W;
  localparam integer COUNT_W = WTS_TAS_HELD_W + FRAC_W;
  localparam integer BYTES_W = 6;
  localparam integer STEP_W = WTS_TAS_HELD_STEP_W;
  localparam integer RATE_W = 5;
  localparam integer DRAIN_W = STEP_W + RATE_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [STEP_W-1:0] time_step;
  input wire [WTS_SPEED_W-1:0] speed;
  input wire mac_accept;
  input wire mac_last;
  input wire [WTS_WORD_KEEP_W-1:0] mac_keep;
  output wire [WTS_TAS_HELD_W-1:0] held_bytes;

  function [BYTES_W-1:0] keep_bytes;
    input [WTS_WORD_KEEP_W-1:0] keep;
    integer i;
    begin
      keep_bytes = {BYTES_W{1'b0}};
      for (i = 0; i < WTS_WORD_KEEP_W; i = i + 1) begin
        keep_bytes = keep_bytes + {{(BYTES_W - 1) {1'b0}}, keep[i]};
      end
    end
  endfunction

  // Register the transmit side, which sits far away
  reg accept_q;
  reg last_q;
  reg first_q;
  reg [BYTES_W-1:0] bytes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      last_q   <= 1'b0;
      first_q  <= 1'b1;
      bytes_q  <= {BYTES_W{1'b0}};
    end else begin
      accept_q <= mac_accept;
      last_q   <= mac_accept && mac_last;
      bytes_q  <= keep_bytes(mac_keep);
      if (accept_q) begin
        first_q <= last_q;
      end
    end
  end

  // Drain by the advance of the distributed time
  reg [DRAIN_W-1:0] drain_q;
  reg [RATE_W-1:0] rate;

  always @(*) begin
    case (speed)
      WTS_SPEED_1G: rate = WTS_TAS_HELD_RATE_1G;
      WTS_SPEED_2G5: rate = WTS_TAS_HELD_RATE_2G5;
      WTS_SPEED_5G: rate = WTS_TAS_HELD_RATE_5G;
      default: rate = WTS_TAS_HELD_RATE_10G;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= {DRAIN_W{1'b0}};
    end else begin
      drain_q <= time_step * rate;
    end
  end

  // Add the bytes of the accepted word. The first word also brings the FCS,
  // preamble and gap, which the rest of the frame on the MAC gives up with it.
  wire [BYTES_W-1:0] word_overhead = first_q ? WTS_TAS_GUARD_OVERHEAD[BYTES_W-1:0] :
      {BYTES_W{1'b0}};
  wire [BYTES_W-1:0] word_total = bytes_q + word_overhead;

  // Drain at the line rate
  reg [COUNT_W-1:0] held_q;
  wire [COUNT_W-1:0] drain_wide = {{(COUNT_W - DRAIN_W) {1'b0}}, drain_q};
  wire [COUNT_W-1:0] held_drained = (held_q > drain_wide) ? held_q - drain_wide : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] held_add = !accept_q ? {COUNT_W{1'b0}} :
      {{(COUNT_W - FRAC_W - BYTES_W) {1'b0}}, word_total, {FRAC_W{1'b0}}};
  wire [COUNT_W:0] held_sum = {1'b0, held_drained} + {1'b0, held_add};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {COUNT_W{1'b0}};
    end else begin
      held_q <= held_sum[COUNT_W] ? COUNT_MAX : held_sum[COUNT_W-1:0];
    end
  end

  // Round up to whole bytes
  wire [WTS_TAS_HELD_W:0] held_up = {1'b0, held_q[COUNT_W-1:FRAC_W]} +
      {{WTS_TAS_HELD_W{1'b0}}, |held_q[FRAC_W-1:0]};

  assign held_bytes = held_up[WTS_TAS_HELD_W] ? {WTS_TAS_HELD_W{1'b1}} :
      held_up[WTS_TAS_HELD_W-1:0];

endmodule
