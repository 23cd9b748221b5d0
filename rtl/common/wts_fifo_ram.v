// RAM-based FIFO with prefetch

module wts_fifo_ram (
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

  parameter integer WIDTH = 32;
  parameter integer DEPTH = 1024;

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST_ENTRY = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  // Prefetch buffer levels
  localparam [1:0] PREFETCH_EMPTY = 2'd0;
  localparam [1:0] PREFETCH_ONE = 2'd1;
  localparam [1:0] PREFETCH_FULL = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  output wire full;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;
  output wire empty;
  output wire [COUNT_W-1:0] count;

  reg [PTR_W-1:0] fifo_wr_ptr;
  reg [PTR_W-1:0] fifo_rd_ptr;
  reg [COUNT_W-1:0] fifo_count;
  reg [COUNT_W-1:0] fifo_ram_count;
  reg fifo_read_s1;
  reg [1:0] fifo_prefetch_level;
  reg [WIDTH-1:0] fifo_head;
  reg [WIDTH-1:0] fifo_second;
  wire [WIDTH-1:0] fifo_ram_rd_data_s1;

  wire fifo_push = push && !full;
  wire fifo_pop = pop && !empty;

  // Level of the prefetch buffer once this cycle's pop and arriving read are in
  wire [1:0] fifo_level_after_pop = fifo_prefetch_level - {1'b0, fifo_pop};
  wire [1:0] fifo_level_committed = fifo_level_after_pop + {1'b0, fifo_read_s1};

  // Bypass the RAM while it holds no unread word and the buffer has room. A
  // word landing from the RAM in the same cycle goes in ahead of it.
  wire fifo_ram_empty = (fifo_ram_count == {COUNT_W{1'b0}});
  wire fifo_bypass = fifo_push && fifo_ram_empty && (fifo_level_committed != PREFETCH_FULL);
  wire fifo_ram_write = fifo_push && !fifo_bypass;

  // Read ahead when the word will find room in the buffer
  wire fifo_ram_read = !fifo_ram_empty &&
      (fifo_level_committed == PREFETCH_EMPTY || fifo_level_committed == PREFETCH_ONE);

  wts_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .rd_en(fifo_ram_read),
      .rd_addr(fifo_rd_ptr),
      .rd_data(fifo_ram_rd_data_s1),
      .wr_en(fifo_ram_write),
      .wr_addr(fifo_wr_ptr),
      .wr_data(push_data)
  );

  // Advance pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {PTR_W{1'b0}};
      fifo_rd_ptr <= {PTR_W{1'b0}};
      fifo_count <= {COUNT_W{1'b0}};
      fifo_ram_count <= {COUNT_W{1'b0}};
      fifo_read_s1 <= 1'b0;
      fifo_prefetch_level <= PREFETCH_EMPTY;
    end else begin
      if (fifo_ram_write) begin
        fifo_wr_ptr <= (fifo_wr_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : fifo_wr_ptr + 1'b1;
      end
      if (fifo_ram_read) begin
        fifo_rd_ptr <= (fifo_rd_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : fifo_rd_ptr + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count <= fifo_count - 1'b1;
      end
      if (fifo_ram_write && !fifo_ram_read) begin
        fifo_ram_count <= fifo_ram_count + 1'b1;
      end else if (fifo_ram_read && !fifo_ram_write) begin
        fifo_ram_count <= fifo_ram_count - 1'b1;
      end
      fifo_read_s1 <= fifo_ram_read;
      fifo_prefetch_level <= fifo_level_committed + {1'b0, fifo_bypass};
    end
  end

  // Shift the prefetch buffer and append the arriving words
  always @(posedge clk) begin
    if (fifo_pop && fifo_prefetch_level == PREFETCH_FULL) begin
      fifo_head <= fifo_second;
    end else if (fifo_read_s1 && fifo_level_after_pop == PREFETCH_EMPTY) begin
      fifo_head <= fifo_ram_rd_data_s1;
    end else if (fifo_bypass && fifo_level_committed == PREFETCH_EMPTY) begin
      fifo_head <= push_data;
    end
    if (fifo_read_s1 && fifo_level_after_pop == PREFETCH_ONE) begin
      fifo_second <= fifo_ram_rd_data_s1;
    end else if (fifo_bypass && fifo_level_committed == PREFETCH_ONE) begin
      fifo_second <= push_data;
    end
  end

  assign full = (fifo_count == FULL_COUNT);
  assign empty = (fifo_prefetch_level == PREFETCH_EMPTY);
  assign count = fifo_count;
  assign pop_data = fifo_head;

endmodule
