// Free cell list

module wts_bm_free (
    clk,
    rst_n,
    alloc_take,
    alloc_ready,
    alloc_cell,
    free_valid,
    free_cell,
    free_count
);

  parameter integer NUM_CELLS = 8192;

  `include "wts_bm.vh"

  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer FIFO_COUNT_W = $clog2(NUM_CELLS + 1);
  localparam [FIFO_COUNT_W-1:0] ALL_CELLS = NUM_CELLS[FIFO_COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire alloc_take;
  output wire alloc_ready;
  output wire [CELL_W-1:0] alloc_cell;
  input wire free_valid;
  input wire [CELL_W-1:0] free_cell;
  output wire [WTS_BM_COUNT_W-1:0] free_count;

  // Cells never handed out since reset
  reg [FIFO_COUNT_W-1:0] free_next_new;

  // The list holds every cell at most once, so the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fifo_empty;
  wire [CELL_W-1:0] fifo_cell;
  wire [FIFO_COUNT_W-1:0] fifo_count;

  // Hand out returned cells first, then never-used ones
  wire free_have_new = (free_next_new != ALL_CELLS);
  wire free_from_fifo = !fifo_empty;

  assign alloc_ready = free_from_fifo || free_have_new;
  assign alloc_cell  = free_from_fifo ? fifo_cell : free_next_new[CELL_W-1:0];

  wts_fifo_ram #(
      .WIDTH(CELL_W),
      .DEPTH(NUM_CELLS)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(free_valid),
      .push_data(free_cell),
      .full(fifo_full),
      .pop(alloc_take && free_from_fifo),
      .pop_data(fifo_cell),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_next_new <= {FIFO_COUNT_W{1'b0}};
    end else if (alloc_take && !free_from_fifo && free_have_new) begin
      free_next_new <= free_next_new + 1'b1;
    end
  end

  // Count returned and never-used cells
  localparam integer PAD_W = WTS_BM_COUNT_W - FIFO_COUNT_W;
  wire [FIFO_COUNT_W-1:0] free_unused = ALL_CELLS - free_next_new;

  generate
    if (PAD_W > 0) begin : g_pad
      assign free_count = {{PAD_W{1'b0}}, fifo_count} + {{PAD_W{1'b0}}, free_unused};
    end else begin : g_no_pad
      assign free_count = fifo_count + free_unused;
    end
  endgenerate

endmodule
