// Round-robin arbiter

module wts_rr_arb (
    clk,
    rst_n,
    req,
    advance,
    grant,
    grant_index
);

  parameter integer N = 4;

  localparam integer INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer DOUBLE_N = 2 * N;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output wire [N-1:0] grant;
  output wire [INDEX_W-1:0] grant_index;

  // Requesters above the last grant, all ones after reset
  reg [N-1:0] arb_above_last;

  reg [DOUBLE_N-1:0] arb_any_below;
  reg [N-1:0] arb_above_grant;
  wire [DOUBLE_N-1:0] arb_double_req = {req, req & arb_above_last};
  wire [DOUBLE_N-1:0] arb_double_grant = arb_double_req & ~arb_any_below;
  integer shift;
  integer grant_shift;
  genvar b;

  // Requesters whose index has a given bit set
  function [N-1:0] index_bit_mask;
    input integer bit_position;
    integer requester;
    begin
      index_bit_mask = {N{1'b0}};
      for (requester = 0; requester < N; requester = requester + 1) begin
        index_bit_mask[requester] = ((requester / (2 ** bit_position)) % 2) == 1;
      end
    end
  endfunction

  // Find the first request with a log-depth prefix OR
  always @(*) begin
    arb_any_below = arb_double_req << 1;
    for (shift = 1; shift < DOUBLE_N; shift = shift * 2) begin
      arb_any_below = arb_any_below | (arb_any_below << shift);
    end
  end

  assign grant = arb_double_grant[N-1:0] | arb_double_grant[DOUBLE_N-1:N];

  // Encode the one-hot grant
  generate
    for (b = 0; b < INDEX_W; b = b + 1) begin : g_index
      assign grant_index[b] = |(grant & index_bit_mask(b));
    end
  endgenerate

  // Mask of requesters above the granted one
  always @(*) begin
    arb_above_grant = grant << 1;
    for (grant_shift = 1; grant_shift < N; grant_shift = grant_shift * 2) begin
      arb_above_grant = arb_above_grant | (arb_above_grant << grant_shift);
    end
  end

  // Move the pointer past a grant that is used
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_above_last <= {N{1'b1}};
    end else if (advance && (|req)) begin
      arb_above_last <= arb_above_grant;
    end
  end

endmodule
