// Stream gate context and list RAMs

module wts_psfp_gate_store (
    clk,
    rst_n,
    ctx_en,
    ctx_we,
    ctx_addr,
    ctx_wdata,
    ctx_rdata,
    list_en,
    list_we,
    list_addr,
    list_wdata,
    list_rdata,
    store_init_done
);

  `include "wts_psfp.vh"

  localparam integer ROW_W = WTS_SGATE_LIST_ROW_W;
  localparam [ROW_W-1:0] LAST_ROW = WTS_SGATE_LIST_ROWS[ROW_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire ctx_en;
  input wire ctx_we;
  input wire [WTS_SGATE_W-1:0] ctx_addr;
  input wire [WTS_SGATE_C_W-1:0] ctx_wdata;
  output wire [WTS_SGATE_C_W-1:0] ctx_rdata;
  input wire list_en;
  input wire list_we;
  input wire [WTS_SGATE_LIST_ADDR_W-1:0] list_addr;
  input wire [WTS_SGATE_WORD_W-1:0] list_wdata;
  output wire [WTS_SGATE_WORD_W-1:0] list_rdata;
  output reg store_init_done;

  reg [ROW_W-1:0] sweep_row;
  wire sweep = !store_init_done;

  // Init sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row <= {ROW_W{1'b0}};
      store_init_done <= 1'b0;
    end else if (sweep) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == LAST_ROW) begin
        store_init_done <= 1'b1;
      end
    end
  end

  // Context of every gate, reset to the reset admin state
  reg [WTS_SGATE_C_W-1:0] reset_word;

  always @(*) begin
    reset_word = {WTS_SGATE_C_W{1'b0}};
    reset_word[WTS_SGATE_C_ADMIN_STATE_LSB+:WTS_SGATE_STATE_W] = WTS_SGATE_STATE_RESET;
  end

  wts_ram_1rw #(
      .WIDTH(WTS_SGATE_C_W),
      .DEPTH(WTS_NUM_SGATES)
  ) u_context (
      .clk  (clk),
      .en   (sweep || ctx_en),
      .we   (sweep || ctx_we),
      .addr (sweep ? sweep_row[WTS_SGATE_W-1:0] : ctx_addr),
      .wdata(sweep ? reset_word : ctx_wdata),
      .rdata(ctx_rdata)
  );

  // List banks, four ways by the low entry bits
  wire [1:0] list_way = list_addr[1:0];
  wire [ROW_W-1:0] list_row = list_addr[WTS_SGATE_LIST_ADDR_W-1:2];
  reg [1:0] list_way_q;
  wire [WTS_SGATE_LIST_WAYS*WTS_SGATE_WORD_W-1:0] way_rdata;

  always @(posedge clk) begin
    if (list_en) begin
      list_way_q <= list_way;
    end
  end

  genvar way;
  generate
    for (way = 0; way < WTS_SGATE_LIST_WAYS; way = way + 1) begin : g_list
      wire way_sel = list_en && (list_way == way);
      wts_ram_1rw #(
          .WIDTH(WTS_SGATE_WORD_W),
          .DEPTH(WTS_SGATE_LIST_ROWS)
      ) u_list (
          .clk  (clk),
          .en   (sweep || way_sel),
          .we   (sweep || (way_sel && list_we)),
          .addr (sweep ? sweep_row : list_row),
          .wdata(sweep ? {WTS_SGATE_WORD_W{1'b0}} : list_wdata),
          .rdata(way_rdata[way*WTS_SGATE_WORD_W+:WTS_SGATE_WORD_W])
      );
    end
  endgenerate

  assign list_rdata = way_rdata[list_way_q*WTS_SGATE_WORD_W+:WTS_SGATE_WORD_W];

endmodule
