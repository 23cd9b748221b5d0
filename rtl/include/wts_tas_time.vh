// Schedule time arithmetic

localparam integer WTS_TAS_NS_SUM_W = 34;
localparam [WTS_TAS_NS_SUM_W-1:0] WTS_TAS_SUM_PER_SEC = 34'd1000000000;

// Seconds carried out of a nanosecond sum below 6 * 10^9
function [2:0] wts_tas_sec_carry;
  input [WTS_TAS_NS_SUM_W-1:0] ns_sum;
  begin
    if (ns_sum >= 5 * WTS_TAS_SUM_PER_SEC) wts_tas_sec_carry = 3'd5;
    else if (ns_sum >= 4 * WTS_TAS_SUM_PER_SEC) wts_tas_sec_carry = 3'd4;
    else if (ns_sum >= 3 * WTS_TAS_SUM_PER_SEC) wts_tas_sec_carry = 3'd3;
    else if (ns_sum >= 2 * WTS_TAS_SUM_PER_SEC) wts_tas_sec_carry = 3'd2;
    else if (ns_sum >= WTS_TAS_SUM_PER_SEC) wts_tas_sec_carry = 3'd1;
    else wts_tas_sec_carry = 3'd0;
  end
endfunction

// Nanoseconds left in a sum once its whole seconds are taken out
function [WTS_TAS_NS_W-1:0] wts_tas_ns_rest;
  input [WTS_TAS_NS_SUM_W-1:0] ns_sum;
  input [2:0] carry;
  reg [WTS_TAS_NS_SUM_W-1:0] whole;
  // The normalized rest is below 10^9, so its top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WTS_TAS_NS_SUM_W-1:0] rest;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    case (carry)
      3'd1: whole = WTS_TAS_SUM_PER_SEC;
      3'd2: whole = 2 * WTS_TAS_SUM_PER_SEC;
      3'd3: whole = 3 * WTS_TAS_SUM_PER_SEC;
      3'd4: whole = 4 * WTS_TAS_SUM_PER_SEC;
      3'd5: whole = 5 * WTS_TAS_SUM_PER_SEC;
      default: whole = {WTS_TAS_NS_SUM_W{1'b0}};
    endcase
    rest = ns_sum - whole;
    wts_tas_ns_rest = rest[WTS_TAS_NS_W-1:0];
  end
endfunction
