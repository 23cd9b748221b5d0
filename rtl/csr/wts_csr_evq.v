// Counter event FIFO

module wts_csr_evq (
    clk,
    rst_n,
    event_valid,
    event_addr,
    event_inc,
    issue,
    issue_ready,
    issue_addr,
    issue_inc
);

  parameter integer DEPTH = 16;
  parameter integer INC_W = 1;
  parameter integer ENTRIES = 8;
  parameter integer MERGE_W = 6;

  localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer PTR_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam integer COUNT_W = $clog2(ENTRIES + 1);
  localparam [PTR_W-1:0] LAST_ENTRY = ENTRIES[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL_COUNT = ENTRIES[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_ENTRY = 1;

  input wire clk;
  input wire rst_n;
  input wire event_valid;
  input wire [ADDR_W-1:0] event_addr;
  input wire [INC_W-1:0] event_inc;
  input wire issue;
  output wire issue_ready;
  output wire [ADDR_W-1:0] issue_addr;
  output wire [MERGE_W-1:0] issue_inc;

  reg [ADDR_W-1:0] entry_addr[0:ENTRIES-1];
  reg [MERGE_W-1:0] entry_inc[0:ENTRIES-1];
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [COUNT_W-1:0] entry_count;

  wire [PTR_W-1:0] tail_ptr = (wr_ptr == {PTR_W{1'b0}}) ? LAST_ENTRY : wr_ptr - 1'b1;
  wire queue_empty = (entry_count == {COUNT_W{1'b0}});
  wire queue_full = (entry_count == FULL_COUNT);

  // Add an event to the newest entry when it counts the same counter and
  // stays in the FIFO this cycle
  wire tail_stays = !queue_empty && !(issue && (entry_count == ONE_ENTRY));
  wire merge_tail = event_valid && tail_stays && (entry_addr[tail_ptr] == event_addr);
  // The carry is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MERGE_W:0] merge_sum = {1'b0, entry_inc[tail_ptr]} +
      {{(MERGE_W + 1 - INC_W) {1'b0}}, event_inc};
  /* verilator lint_on UNUSEDSIGNAL */

  // A full FIFO takes an event only in a cycle that frees an entry
  wire push_wanted = event_valid && !merge_tail;
  wire push = push_wanted && (!queue_full || issue);
  // Lost events are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire event_lost = push_wanted && queue_full && !issue;
  /* verilator lint_on UNUSEDSIGNAL */

  // Store and merge entries
  always @(posedge clk) begin
    if (push) begin
      entry_addr[wr_ptr] <= event_addr;
      entry_inc[wr_ptr]  <= {{(MERGE_W - INC_W) {1'b0}}, event_inc};
    end
    if (merge_tail) begin
      entry_inc[tail_ptr] <= merge_sum[MERGE_W-1:0];
    end
  end

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      entry_count <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      end
      if (issue) begin
        rd_ptr <= (rd_ptr == LAST_ENTRY) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      end
      if (push && !issue) begin
        entry_count <= entry_count + 1'b1;
      end else if (issue && !push) begin
        entry_count <= entry_count - 1'b1;
      end
    end
  end

  assign issue_ready = !queue_empty;
  assign issue_addr  = entry_addr[rd_ptr];
  assign issue_inc   = entry_inc[rd_ptr];

endmodule
