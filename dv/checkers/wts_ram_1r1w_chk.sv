// Two-port RAM checker

module wts_ram_1r1w_chk #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  default clocking @(posedge clk);
  endclocking

  // Read port rules
  a_rd_en_known :
  assert property (!$isunknown(rd_en))
  else $error("wts_ram_1r1w: unknown read enable");

  a_rd_addr_known :
  assert property (rd_en |-> !$isunknown(rd_addr))
  else $error("wts_ram_1r1w: unknown read address");

  a_rd_addr_range :
  assert property (rd_en |-> int'(rd_addr) < DEPTH)
  else $error("wts_ram_1r1w: read address %0d beyond depth %0d", rd_addr, DEPTH);

  // Write port rules
  a_wr_en_known :
  assert property (!$isunknown(wr_en))
  else $error("wts_ram_1r1w: unknown write enable");

  a_wr_addr_known :
  assert property (wr_en |-> !$isunknown(wr_addr))
  else $error("wts_ram_1r1w: unknown write address");

  a_wr_addr_range :
  assert property (wr_en |-> int'(wr_addr) < DEPTH)
  else $error("wts_ram_1r1w: write address %0d beyond depth %0d", wr_addr, DEPTH);

endmodule

bind wts_ram_1r1w wts_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_wts_ram_1r1w_chk (
    .clk(clk),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .wr_en(wr_en),
    .wr_addr(wr_addr)
);
