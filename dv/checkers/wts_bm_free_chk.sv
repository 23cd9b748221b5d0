// Free list checker

module wts_bm_free_chk #(
    parameter  int NUM_CELLS = 8192,
    localparam int CELL_W    = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_take,
    input logic alloc_ready,
    input logic [CELL_W-1:0] alloc_cell,
    input logic free_valid,
    input logic [CELL_W-1:0] free_cell,
    input logic [13:0] free_count
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Track the cells handed out
  bit held[NUM_CELLS];
  int held_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (held[c]) held[c] <= 1'b0;
      held_count <= 0;
    end else begin
      if (free_valid) held[free_cell] <= 1'b0;
      if (alloc_take) held[alloc_cell] <= 1'b1;
      held_count <= held_count + int'(alloc_take) - int'(free_valid);
    end
  end

  // Check the caller's rules
  a_take_ready :
  assert property (alloc_take |-> alloc_ready)
  else $error("wts_bm_free: cell taken while none is ready");

  a_return_held :
  assert property (free_valid |-> held[free_cell])
  else $error("wts_bm_free: cell %0d returned while free", free_cell);

  // Forbid a second hand-out
  a_no_duplicate :
  assert property (alloc_take |-> !held[alloc_cell])
  else $error("wts_bm_free: cell %0d handed out while held", alloc_cell);

  // Count every cell once
  a_conservation :
  assert property (int'(free_count) + held_count == NUM_CELLS)
  else $error("wts_bm_free: free %0d + held %0d is not %0d", free_count, held_count, NUM_CELLS);

  // Offer a cell while any is free
  a_ready_when_free :
  assert property (free_count != 14'd0 |-> alloc_ready)
  else $error("wts_bm_free: %0d cells free and none ready", free_count);

  // Exhaustion and refill
  c_free_list_empty :
  cover property (free_count == 14'd0);
  c_refill_after_empty :
  cover property (free_count == 14'd0 ##1 free_count != 14'd0);

endmodule

bind wts_bm_free wts_bm_free_chk #(
    .NUM_CELLS(NUM_CELLS)
) u_wts_bm_free_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_take(alloc_take),
    .alloc_ready(alloc_ready),
    .alloc_cell(alloc_cell),
    .free_valid(free_valid),
    .free_cell(free_cell),
    .free_count(free_count)
);
