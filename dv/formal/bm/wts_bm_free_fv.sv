// Free list formal harness

module wts_bm_free_fv (
    input logic clk
);

  localparam int NUM_CELLS = 16;
  localparam int CELL_W = 4;

  (* anyseq *) logic want_alloc;
  (* anyseq *) logic want_free;
  (* anyseq *) logic [CELL_W-1:0] pick;

  logic rst_n;
  logic [NUM_CELLS-1:0] held;
  logic alloc_ready;
  logic [CELL_W-1:0] alloc_cell;
  logic [13:0] free_count;
  logic [4:0] held_count;

  wire alloc_take = rst_n && want_alloc && alloc_ready;
  wire free_valid = rst_n && want_free && held[pick];

  // Start in reset
  initial rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  wts_bm_free #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_take(alloc_take),
      .alloc_ready(alloc_ready),
      .alloc_cell(alloc_cell),
      .free_valid(free_valid),
      .free_cell(pick),
      .free_count(free_count)
  );

  // Track the cells handed out
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= (held | (alloc_take ? (16'd1 << alloc_cell) : 16'd0)) &
          ~(free_valid ? (16'd1 << pick) : 16'd0);
    end
  end

  always_comb begin
    held_count = '0;
    for (int c = 0; c < NUM_CELLS; c++) held_count = held_count + 5'(held[c]);
  end

  // No cell is handed out twice, and none is lost
  always @(posedge clk) begin
    if (rst_n) begin
      a_no_duplicate : assert (!alloc_take || !held[alloc_cell]);
      a_conservation : assert (free_count + 14'(held_count) == 14'(NUM_CELLS));
    end
  end

endmodule
