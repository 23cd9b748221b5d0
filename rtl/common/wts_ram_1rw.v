// Single-port RAM wrapper

module wts_ram_1rw (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer WIDTH = 32;
  parameter integer DEPTH = 256;

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Macro choices
  localparam integer MACRO_64X21 = 0;
  localparam integer MACRO_64X25 = 1;
  localparam integer MACRO_64X28 = 2;
  localparam integer MACRO_64X256 = 3;
  localparam integer MACRO_128X64 = 4;
  localparam integer MACRO_256X32 = 5;
  localparam integer MACRO_256X34 = 6;
  localparam integer MACRO_256X256 = 7;
  localparam integer MACRO_2048X39 = 8;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  function integer macro_depth;
    input integer macro;
    begin
      case (macro)
        MACRO_64X21, MACRO_64X25, MACRO_64X28, MACRO_64X256: macro_depth = 64;
        MACRO_128X64: macro_depth = 128;
        MACRO_256X32, MACRO_256X34, MACRO_256X256: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer macro;
    begin
      case (macro)
        MACRO_64X21: macro_width = 21;
        MACRO_64X25: macro_width = 25;
        MACRO_64X28: macro_width = 28;
        MACRO_64X256: macro_width = 256;
        MACRO_128X64: macro_width = 64;
        MACRO_256X32: macro_width = 32;
        MACRO_256X34: macro_width = 34;
        MACRO_256X256: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  // Footprint from the LEF SIZE in units of 0.01 um2, rounded to 0.1 um
  // per side so that large tilings stay within 32 bits.
  function integer macro_area;
    input integer macro;
    begin
      case (macro)
        MACRO_64X21: macro_area = 55 * 112;
        MACRO_64X25: macro_area = 131 * 60;
        MACRO_64X28: macro_area = 146 * 60;
        MACRO_64X256: macro_area = 333 * 468;
        MACRO_128X64: macro_area = 167 * 216;
        MACRO_256X32: macro_area = 84 * 420;
        MACRO_256X34: macro_area = 89 * 420;
        MACRO_256X256: macro_area = 333 * 840;
        default: macro_area = 203 * 1666;
      endcase
    end
  endfunction

  // Pick the macro with the smallest tiled area, the fewest tiles on a tie
  function integer best_macro;
    input integer width;
    input integer depth;
    integer macro;
    integer tiles;
    integer area;
    integer best_area;
    integer best_tiles;
    begin
      best_macro = 0;
      best_area  = 0;
      best_tiles = 0;
      for (macro = 0; macro <= MACRO_2048X39; macro = macro + 1) begin
        tiles = ((depth + macro_depth(macro) - 1) / macro_depth(macro)) *
            ((width + macro_width(macro) - 1) / macro_width(macro));
        area = tiles * macro_area(macro);
        if (macro == 0 || area < best_area || (area == best_area && tiles < best_tiles)) begin
          best_macro = macro;
          best_area  = area;
          best_tiles = tiles;
        end
      end
    end
  endfunction

  localparam integer MACRO = best_macro(WIDTH, DEPTH);
  localparam integer MACRO_DEPTH = macro_depth(MACRO);
  localparam integer MACRO_WIDTH = macro_width(MACRO);
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer TILED_WIDTH = COLUMNS * MACRO_WIDTH;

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
      reg [WIDTH-1:0] rdata_q;

      // Read before write
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      wire [TILED_WIDTH-1:0] tiled_wdata;
      wire [ROWS*TILED_WIDTH-1:0] row_rdata;
      reg [ROW_W-1:0] read_row_q;
      genvar r;
      genvar c;

      // Split address into row and macro word
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_row
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = {ROW_W{1'b0}};
      end

      // Pad write data to whole macros
      if (TILED_WIDTH > WIDTH) begin : g_pad
        assign tiled_wdata = {{(TILED_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign tiled_wdata = wdata;
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (en) begin
          read_row_q <= row;
        end
      end

      assign rdata = row_rdata[read_row_q*TILED_WIDTH+:WIDTH];

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = r;
        wire row_en = en && (row == ROW_INDEX);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_wdata = tiled_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rdata;

          assign row_rdata[r*TILED_WIDTH+c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

          if (MACRO == MACRO_64X21) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (MACRO == MACRO_64X25) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (MACRO == MACRO_64X28) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (MACRO == MACRO_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (MACRO == MACRO_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (MACRO == MACRO_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (MACRO == MACRO_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (MACRO == MACRO_256X256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(macro_wdata),
                .rd_out(macro_rdata)
            );
          end
        end
      end
    end
  endgenerate

endmodule
