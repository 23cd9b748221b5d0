// Two-port RAM wrapper

module wts_ram_1r1w (
    clk,
    rd_en,
    rd_addr,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  parameter integer WIDTH = 32;
  parameter integer DEPTH = 256;

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // fakeregfile_128x64 geometry
  localparam integer MACRO_DEPTH = 128;
  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_ADDR_W = 7;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer TILED_WIDTH = COLUMNS * MACRO_WIDTH;

  input wire clk;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;

  // Keep small arrays in flops
`ifdef WTS_ASAP7_MACROS
  localparam integer BEHAVIOURAL_MAX_BITS = 4096;
  localparam integer USE_MACROS = (WIDTH * DEPTH > BEHAVIOURAL_MAX_BITS) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_behavioural
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write port
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read port, old data on a same-address write
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [ROW_W-1:0] rd_row;
      wire [ROW_W-1:0] wr_row;
      wire [TILED_WIDTH-1:0] tiled_wr_data;
      wire [TILED_WIDTH-1:0] tiled_wr_mask;
      wire [ROWS*TILED_WIDTH-1:0] row_rd_data;
      reg [ROW_W-1:0] rd_row_q;
      genvar r;
      genvar c;

      // Split addresses into row and macro word
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_row = rd_addr[ADDR_W-1:MACRO_ADDR_W];
        assign wr_row = wr_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_rd_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign macro_wr_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_row = {ROW_W{1'b0}};
        assign wr_row = {ROW_W{1'b0}};
      end

      // Pad write data and mask off the unused bits
      if (TILED_WIDTH > WIDTH) begin : g_pad
        assign tiled_wr_data = {{(TILED_WIDTH - WIDTH) {1'b0}}, wr_data};
        assign tiled_wr_mask = {{(TILED_WIDTH - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
      end else begin : g_no_pad
        assign tiled_wr_data = wr_data;
        assign tiled_wr_mask = {TILED_WIDTH{1'b1}};
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = row_rd_data[rd_row_q*TILED_WIDTH+:WIDTH];

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = r;
        wire row_rd_en = rd_en && (rd_row == ROW_INDEX);
        wire row_wr_en = wr_en && (wr_row == ROW_INDEX);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_rd_data;

          assign row_rd_data[r*TILED_WIDTH+c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd_data;

          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(macro_rd_addr),
              .rdata_out(macro_rd_data),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(macro_wr_addr),
              .wdata_in(tiled_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(tiled_wr_mask[c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

endmodule
