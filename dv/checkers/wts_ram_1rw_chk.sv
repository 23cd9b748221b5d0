// Single-port RAM checker

module wts_ram_1rw_chk #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr
);

  default clocking @(posedge clk);
  endclocking

  // Access rules
  a_en_known :
  assert property (!$isunknown(en))
  else $error("wts_ram_1rw: unknown enable");

  a_access_known :
  assert property (en |-> !$isunknown({we, addr}))
  else $error("wts_ram_1rw: unknown write enable or address");

  a_addr_range :
  assert property (en |-> int'(addr) < DEPTH)
  else $error("wts_ram_1rw: address %0d beyond depth %0d", addr, DEPTH);

endmodule

bind wts_ram_1rw wts_ram_1rw_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wts_ram_1rw_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
