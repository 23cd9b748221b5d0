// Statistics counter engine

module wts_csr_counter (
    clk,
    rst_n,
    event_valid,
    event_addr,
    event_inc,
    read_valid,
    read_addr,
    read_ack,
    read_data,
    init_done
);

  `include "wts_csr.vh"

  parameter integer DEPTH = 16;
  parameter integer INC_W = 1;
  parameter integer STORE = WTS_CNT_STORE_PENDING;
  parameter integer ENTRIES = WTS_CNT_FIFO_DEPTH;
  parameter integer READ_PORT = WTS_CNT_READ_SHARED;

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH[ADDR_W-1:0] - 1'b1;
  localparam integer PEND_EVENTS = WTS_CNT_PEND_SPAN * DEPTH + WTS_CNT_PEND_EXTRA;
  localparam integer PEND_W = $clog2(PEND_EVENTS * ((1 << INC_W) - 1) + 1);
  localparam integer OP_W = (STORE == WTS_CNT_STORE_FIFO) ? INC_W + WTS_CNT_MERGE_W : PEND_W;

  input wire clk;
  input wire rst_n;
  input wire event_valid;
  input wire [ADDR_W-1:0] event_addr;
  input wire [INC_W-1:0] event_inc;
  input wire read_valid;
  input wire [ADDR_W-1:0] read_addr;
  output wire read_ack;
  output wire [WTS_CNT_W-1:0] read_data;
  output wire init_done;

  wire issue_ready;
  wire issue_event;
  wire [ADDR_W-1:0] head_addr;
  wire [OP_W-1:0] head_inc;

  reg sweep_done;
  reg [ADDR_W-1:0] sweep_addr;
  reg read_valid_s1;

  reg op_valid_s1;
  reg [ADDR_W-1:0] op_addr_s1;
  reg [OP_W-1:0] op_inc_s1;
  reg op_valid_s2;
  reg [ADDR_W-1:0] op_addr_s2;
  reg [WTS_CNT_HALF_W-1:0] low_s2;
  reg carry_s2;
  reg [WTS_CNT_HALF_W-1:0] high_base_s2;
  reg op_valid_s3;
  reg [ADDR_W-1:0] op_addr_s3;
  reg [WTS_CNT_HALF_W-1:0] low_s3;
  reg [WTS_CNT_HALF_W-1:0] high_s3;

  wire [WTS_CNT_W-1:0] ram_rd_data;

  // Hold events ahead of the update pipeline
  generate
    if (STORE == WTS_CNT_STORE_FIFO) begin : g_fifo
      wts_csr_evq #(
          .DEPTH  (DEPTH),
          .INC_W  (INC_W),
          .ENTRIES(ENTRIES),
          .MERGE_W(OP_W)
      ) u_store (
          .clk(clk),
          .rst_n(rst_n),
          .event_valid(event_valid),
          .event_addr(event_addr),
          .event_inc(event_inc),
          .issue(issue_event),
          .issue_ready(issue_ready),
          .issue_addr(head_addr),
          .issue_inc(head_inc)
      );
    end else begin : g_pending
      wts_csr_pend #(
          .DEPTH (DEPTH),
          .INC_W (INC_W),
          .PEND_W(OP_W)
      ) u_store (
          .clk(clk),
          .rst_n(rst_n),
          .event_valid(event_valid),
          .event_addr(event_addr),
          .event_inc(event_inc),
          .issue(issue_event),
          .issue_ready(issue_ready),
          .issue_addr(head_addr),
          .issue_inc(head_inc)
      );
    end
  endgenerate

  // Issue one update per cycle. With a shared read port a management read
  // takes the RAM in its own cycle, and the update due then waits in the
  // store. A read copy leaves the port to the updates.
  generate
    if (READ_PORT == WTS_CNT_READ_SHARED) begin : g_issue_shared
      assign issue_event = sweep_done && issue_ready && !read_valid;
    end else begin : g_issue_free
      assign issue_event = sweep_done && issue_ready;
    end
  endgenerate

  // Answer management reads one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= read_valid && sweep_done;
    end
  end

  // Clear every counter after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done <= 1'b0;
      sweep_addr <= {ADDR_W{1'b0}};
    end else if (!sweep_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == LAST_ADDR) begin
        sweep_done <= 1'b1;
      end
    end
  end

  // Stage 1, RAM read under way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= issue_event;
    end
  end

  always @(posedge clk) begin
    op_addr_s1 <= head_addr;
    op_inc_s1  <= head_inc;
  end

  // Stage 2, forward the newer low half and add the increment. The op in
  // stage 2 holds the newest low half, and the op in stage 3 wrote in the
  // cycle of this read, which returns the old word.
  wire forward_s2 = op_valid_s2 && (op_addr_s2 == op_addr_s1);
  wire forward_s3 = op_valid_s3 && (op_addr_s3 == op_addr_s1);
  wire [WTS_CNT_HALF_W-1:0] low_base_s1 = forward_s2 ? low_s2
      : forward_s3 ? low_s3 : ram_rd_data[0+:WTS_CNT_HALF_W];
  wire [WTS_CNT_HALF_W-1:0] high_base_s1 = forward_s3 ? high_s3
      : ram_rd_data[WTS_CNT_HALF_W+:WTS_CNT_HALF_W];
  wire [WTS_CNT_HALF_W:0] low_sum_s1 = {1'b0, low_base_s1} +
      {{(WTS_CNT_HALF_W + 1 - OP_W) {1'b0}}, op_inc_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
    end else begin
      op_valid_s2 <= op_valid_s1;
    end
  end

  always @(posedge clk) begin
    op_addr_s2 <= op_addr_s1;
    low_s2 <= low_sum_s1[0+:WTS_CNT_HALF_W];
    carry_s2 <= low_sum_s1[WTS_CNT_HALF_W];
    high_base_s2 <= high_base_s1;
  end

  // Stage 3, carry into the high half from the newest copy and write back.
  // The op now in stage 3 was in stage 2 during this op's forwarding, so its
  // high half was not final then.
  wire high_forward_s2 = op_valid_s3 && (op_addr_s3 == op_addr_s2);
  wire [WTS_CNT_HALF_W-1:0] high_sum_s2 = (high_forward_s2 ? high_s3 : high_base_s2) +
      {{(WTS_CNT_HALF_W - 1) {1'b0}}, carry_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s3 <= 1'b0;
    end else begin
      op_valid_s3 <= op_valid_s2;
    end
  end

  always @(posedge clk) begin
    op_addr_s3 <= op_addr_s2;
    low_s3 <= low_s2;
    high_s3 <= high_sum_s2;
  end

  // Counter storage
  wire ram_wr_en = !sweep_done || op_valid_s2;
  wire [ADDR_W-1:0] ram_wr_addr = sweep_done ? op_addr_s2 : sweep_addr;
  wire [WTS_CNT_W-1:0] ram_wr_data = sweep_done ? {high_sum_s2, low_s2} : {WTS_CNT_W{1'b0}};

  wire [ADDR_W-1:0] ram_rd_addr;
  wire ram_rd_en;
  wire [WTS_CNT_W-1:0] mgmt_rd_data;

  // Serve management reads. The write port stores whole 64-bit values, so a
  // management read never sees a half-carried one.
  generate
    if (READ_PORT == WTS_CNT_READ_SHARED) begin : g_read_shared
      assign ram_rd_en = issue_event || read_valid;
      assign ram_rd_addr = read_valid ? read_addr : head_addr;
      assign mgmt_rd_data = ram_rd_data;
    end else begin : g_read_copy
      assign ram_rd_en = issue_event;
      assign ram_rd_addr = head_addr;

      // Write both copies in the same cycle, so they always agree
      wts_ram_1r1w #(
          .WIDTH(WTS_CNT_W),
          .DEPTH(DEPTH)
      ) u_read_copy (
          .clk(clk),
          .rd_en(read_valid),
          .rd_addr(read_addr),
          .rd_data(mgmt_rd_data),
          .wr_en(ram_wr_en),
          .wr_addr(ram_wr_addr),
          .wr_data(ram_wr_data)
      );
    end
  endgenerate

  wts_ram_1r1w #(
      .WIDTH(WTS_CNT_W),
      .DEPTH(DEPTH)
  ) u_counters (
      .clk(clk),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  assign read_ack  = read_valid_s1;
  assign read_data = mgmt_rd_data;
  assign init_done = sweep_done;

endmodule
