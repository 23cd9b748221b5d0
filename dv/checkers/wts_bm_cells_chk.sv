// Cell reference checker

module wts_bm_cells_chk #(
    parameter  int NUM_CELLS = 8192,
    localparam int CELL_W    = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_take,
    input logic [CELL_W-1:0] alloc_cell,
    input logic free_valid,
    input logic [CELL_W-1:0] free_cell,
    input logic free_direct,
    input logic done_valid,
    input logic [CELL_W-1:0] done_cell,
    input logic drop_job_valid,
    input logic [CELL_W-1:0] drop_job_head,
    input logic walk_emit,
    input logic [CELL_W-1:0] walk_cell,
    input logic count_valid,
    input logic count_direct,
    input logic [CELL_W-1:0] count_cell,
    input logic [3:0] count_num,
    input logic [3:0] count_copies
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Held cells, and the copies counted out of each since its allocation
  bit held[NUM_CELLS];
  int counted[NUM_CELLS];
  int counted_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (held[c]) held[c] <= 1'b0;
      foreach (counted[c]) counted[c] <= 0;
    end else begin
      if (count_valid && !count_direct) counted[count_cell] <= counted_next;
      if (free_valid) begin
        held[free_cell] <= 1'b0;
        counted[free_cell] <= 0;
      end
      if (alloc_take) held[alloc_cell] <= 1'b1;
    end
  end

  assign counted_next = counted[count_cell] + int'(count_num);

  // Count never passes the copies, and frees the cell when it reaches them
  a_count_bound :
  assert property (count_valid && !count_direct |-> counted_next <= int'(count_copies))
  else $error("wts_bm: cell %0d counted %0d copies of %0d", count_cell, counted_next, count_copies);

  a_zero_frees :
  assert property (count_valid && !count_direct && counted_next == int'(count_copies) |->
      free_valid && free_cell == count_cell)
  else $error("wts_bm: cell %0d reached zero references and was not freed", count_cell);

  // No free cell is finished by a reader, dropped or walked
  a_done_held :
  assert property (done_valid |-> held[done_cell])
  else $error("wts_bm: read side finished free cell %0d", done_cell);

  a_drop_held :
  assert property (drop_job_valid |-> held[drop_job_head])
  else $error("wts_bm: drop of a copy at free cell %0d", drop_job_head);

  a_walk_held :
  assert property (walk_emit |-> held[walk_cell])
  else $error("wts_bm: walker passed free cell %0d", walk_cell);

endmodule

bind wts_bm wts_bm_cells_chk #(
    .NUM_CELLS(NUM_CELLS)
) u_wts_bm_cells_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_take(alloc_take),
    .alloc_cell(alloc_cell),
    .free_valid(free_valid),
    .free_cell(free_cell),
    .free_direct(free_direct),
    .done_valid(done_valid),
    .done_cell(done_cell),
    .drop_job_valid(drop_job_valid),
    .drop_job_head(drop_job_head),
    .walk_emit(u_release.walk_emit),
    .walk_cell(u_release.walk_current),
    .count_valid(u_release.c1_valid),
    .count_direct(u_release.c1_direct),
    .count_cell(u_release.c1_cell),
    .count_num(u_release.c1_count),
    .count_copies(u_release.c1_copies)
);
