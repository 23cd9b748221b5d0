// Cut-through opening checker

module wts_bm_open_chk #(
    parameter  int NUM_PORTS = 12,
    parameter  int NUM_CELLS = 8192,
    localparam int CELL_W    = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic open_valid,
    input logic op_valid,
    input logic qm_deq_valid,
    input logic deq_ct,
    input logic [CELL_W-1:0] deq_head,
    input logic [3:0] deq_port,
    input logic [CELL_W-1:0] op_head,
    input logic [2*NUM_PORTS-1:0] op_open
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Note the ports whose copy was dequeued while its opening waits
  logic [NUM_PORTS-1:0] own_dequeued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_dequeued <= '0;
    end else if (open_valid) begin
      own_dequeued <= '0;
    end else if (op_valid && qm_deq_valid && deq_ct && deq_head == op_head &&
                 int'(deq_port) < NUM_PORTS) begin
      own_dequeued[deq_port] <= 1'b1;
    end
  end

  // A copy is never held on one stream after it left on the other
  for (genvar s = 0; s < 2 * NUM_PORTS; s++) begin : g_stream
    a_open_before_own_dequeue :
    assert property (op_open[s] |-> !own_dequeued[s/2])
    else $error("wts_bm_read_open: stream %0d opens a copy already dequeued on its port", s);
  end

  c_own_dequeue_while_waiting :
  cover property (op_valid && qm_deq_valid && deq_ct && deq_head == op_head);

endmodule

bind wts_bm_read_open wts_bm_open_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
) u_wts_bm_open_chk (
    .clk(clk),
    .rst_n(rst_n),
    .open_valid(open_valid),
    .op_valid(op_valid),
    .qm_deq_valid(qm_deq_valid),
    .deq_ct(deq_ct),
    .deq_head(deq_head),
    .deq_port(deq_port),
    .op_head(op_head),
    .op_open(op_open)
);
