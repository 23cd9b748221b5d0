// Flop-based FIFO

module wts_fifo (
    clk,
    rst_n,
    push,
    push_data,
    full,
    pop,
    pop_data,
    empty,
    count
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 4;

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST_ENTRY = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  output wire full;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;
  output wire empty;
  output wire [COUNT_W-1:0] count;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [COUNT_W-1:0] fifo_count;

  wire fifo_push = push && !full;
  wire fifo_pop = pop && !empty;

  // Store pushed word
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= push_data;
    end
  end

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count  <= {COUNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  assign full = (fifo_count == FULL_COUNT);
  assign empty = (fifo_count == {COUNT_W{1'b0}});
  assign count = fifo_count;
  assign pop_data = fifo_mem[fifo_rd_ptr];

endmodule
