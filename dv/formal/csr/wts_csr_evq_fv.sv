// Counter event FIFO proof harness

module wts_csr_evq_fv #(
    parameter int SHARED = 1
) (
    input logic clk,
    input logic event_valid,
    input logic [1:0] event_addr,
    input logic read_valid
);

  localparam int DEPTH = 4;
  localparam int ENTRIES = 8;
  localparam int MERGE_W = 5;
  localparam int READ_GAP = 7;
  localparam int PENDING_W = 5;

  // Reset in the first cycle only
  logic rst_n;
  initial rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  wire issue_ready;
  wire [1:0] issue_addr;
  wire [MERGE_W-1:0] issue_inc;

  // Issue as the engine does after its sweep
  wire issue = issue_ready && (SHARED == 0 || !read_valid);

  wts_csr_evq #(
      .DEPTH  (DEPTH),
      .INC_W  (1),
      .ENTRIES(ENTRIES),
      .MERGE_W(MERGE_W)
  ) u_evq (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(event_valid && rst_n),
      .event_addr(event_addr),
      .event_inc(1'b1),
      .issue(issue),
      .issue_ready(issue_ready),
      .issue_addr(issue_addr),
      .issue_inc(issue_inc)
  );

  // Space the sources as the filter engines see them
  logic event_last;
  logic [2:0] read_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_last <= 1'b0;
      read_age   <= 3'(READ_GAP);
    end else begin
      event_last <= event_valid;
      read_age   <= read_valid ? 3'd1 : (read_age == 3'(READ_GAP)) ? read_age : read_age + 3'd1;
    end
  end

  always_comb begin
    if (SHARED != 0) begin
      assume (!(event_valid && event_last));
      assume (!(read_valid && read_age != 3'(READ_GAP)));
    end
  end

  // Increments taken and not yet issued. Every entry holds at least one, so
  // this bounds the entries, and the FIFO cannot fill while it stays low.
  logic [PENDING_W-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= pending + PENDING_W'(event_valid) - (issue ? PENDING_W'(issue_inc) : '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (pending <= 1);
      assert (issue_ready == (pending != 0));
    end
  end

endmodule
