// Stream gate event times

module wts_psfp_gate_time (
    clk,
    time_add_ns,
    time_add_carry,
    time_add_min,
    next_base,
    next_delta,
    end_base,
    end_delta,
    time_next,
    time_end,
    time_next_min,
    time_end_min
);

  `include "wts_psfp.vh"

  localparam integer TW = WTS_SGATE_TIME_W;
  localparam integer NSW = WTS_SGATE_NS_W;
  localparam integer SECW = WTS_SGATE_SEC_W;

  input wire clk;
  input wire time_add_ns;
  input wire time_add_carry;
  input wire time_add_min;
  input wire [TW-1:0] next_base;
  input wire [NSW-1:0] next_delta;
  input wire [TW-1:0] end_base;
  input wire [NSW-1:0] end_delta;
  output reg [TW-1:0] time_next;
  output reg [TW-1:0] time_end;
  output reg [TW-1:0] time_next_min;
  output reg [TW-1:0] time_end_min;

  // Nanoseconds of base + delta for a delta below one second, with the carry
  // into seconds on top. The sum and its excess over one second are formed in
  // parallel, so the wrap costs one add and a select.
  function [NSW:0] ns_add;
    input [NSW-1:0] base_ns;
    input [NSW-1:0] delta;
    reg [NSW-1:0] sum;
    reg [NSW+1:0] excess;
    begin
      sum = base_ns + delta;
      excess = {2'b00, base_ns} + {2'b00, delta} - {2'b00, WTS_SGATE_NS_PER_SEC};
      if (excess[NSW+1]) begin
        ns_add = {1'b0, sum};
      end else begin
        ns_add = {1'b1, excess[NSW-1:0]};
      end
    end
  endfunction

  wire [NSW:0] next_ns = ns_add(next_base[NSW-1:0], next_delta);
  wire [NSW:0] end_ns = ns_add(end_base[NSW-1:0], end_delta);

  reg [SECW-1:0] time_next_sec_s1;
  reg [NSW-1:0] time_next_ns_s1;
  reg time_next_carry_s1;
  reg [SECW-1:0] time_end_sec_s1;
  reg [NSW-1:0] time_end_ns_s1;
  reg time_end_carry_s1;
  reg [NSW-1:0] time_next_min_ns_s2;
  reg time_next_min_carry_s2;
  reg [NSW-1:0] time_end_min_ns_s2;
  reg time_end_min_carry_s2;

  // Add the nanoseconds
  always @(posedge clk) begin
    if (time_add_ns) begin
      time_next_sec_s1 <= next_base[TW-1:NSW];
      time_next_ns_s1 <= next_ns[NSW-1:0];
      time_next_carry_s1 <= next_ns[NSW];
      time_end_sec_s1 <= end_base[TW-1:NSW];
      time_end_ns_s1 <= end_ns[NSW-1:0];
      time_end_carry_s1 <= end_ns[NSW];
    end
  end

  // Carry into seconds, and add the minimum interval to the nanoseconds
  wire [NSW:0] next_min_ns = ns_add(time_next_ns_s1, WTS_SGATE_MIN_INTERVAL);
  wire [NSW:0] end_min_ns = ns_add(time_end_ns_s1, WTS_SGATE_MIN_INTERVAL);

  always @(posedge clk) begin
    if (time_add_carry) begin
      time_next <= {time_next_sec_s1 + {{(SECW - 1) {1'b0}}, time_next_carry_s1}, time_next_ns_s1};
      time_end <= {time_end_sec_s1 + {{(SECW - 1) {1'b0}}, time_end_carry_s1}, time_end_ns_s1};
      time_next_min_ns_s2 <= next_min_ns[NSW-1:0];
      time_next_min_carry_s2 <= next_min_ns[NSW];
      time_end_min_ns_s2 <= end_min_ns[NSW-1:0];
      time_end_min_carry_s2 <= end_min_ns[NSW];
    end
  end

  // Carry the minimum interval into seconds
  always @(posedge clk) begin
    if (time_add_min) begin
      time_next_min <= {
        time_next[TW-1:NSW] + {{(SECW - 1) {1'b0}}, time_next_min_carry_s2}, time_next_min_ns_s2
      };
      time_end_min <= {
        time_end[TW-1:NSW] + {{(SECW - 1) {1'b0}}, time_end_min_carry_s2}, time_end_min_ns_s2
      };
    end
  end

endmodule
