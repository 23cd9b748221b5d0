// Stream identification hash

module wts_prs_hash (
    key,
    index
);

  parameter [8:0] POLY = 9'h011;

  `include "wts_defs.vh"
  `include "wts_prs.vh"

  input wire [WTS_SID_KEY_W-1:0] key;
  output reg [WTS_SID_SET_W-1:0] index;

  reg feedback;
  integer i;

  // Divide the key by the polynomial, MSB first
  always @(*) begin
    index = {WTS_SID_SET_W{1'b0}};
    feedback = 1'b0;
    for (i = WTS_SID_KEY_W - 1; i >= 0; i = i - 1) begin
      feedback = index[WTS_SID_SET_W-1] ^ key[i];
      index = {index[WTS_SID_SET_W-2:0], 1'b0} ^ (POLY & {WTS_SID_SET_W{feedback}});
    end
  end

endmodule
