// Learn request queue

module wts_fdb_learn_queue (
    clk,
    rst_n,
    push,
    push_key,
    push_set,
    push_port,
    push_fail,
    pop,
    head_valid,
    head_key,
    head_set,
    head_port,
    kill_key_valid,
    kill_key,
    kill_all,
    probe_key,
    probe_waiting
);

  `include "wts_defs.vh"
  `include "wts_fdb.vh"

  localparam integer DEPTH = WTS_FDB_LEARN_DEPTH;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST_SLOT = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WTS_FDB_KEY_W-1:0] push_key;
  input wire [WTS_FDB_SET_W-1:0] push_set;
  input wire [WTS_PORT_W-1:0] push_port;
  output wire push_fail;
  input wire pop;
  output wire head_valid;
  output wire [WTS_FDB_KEY_W-1:0] head_key;
  output wire [WTS_FDB_SET_W-1:0] head_set;
  output wire [WTS_PORT_W-1:0] head_port;
  input wire kill_key_valid;
  input wire [WTS_FDB_KEY_W-1:0] kill_key;
  input wire kill_all;
  input wire [WTS_FDB_KEY_W-1:0] probe_key;
  output reg probe_waiting;

  reg [WTS_FDB_KEY_W-1:0] slot_key[0:DEPTH-1];
  reg [WTS_FDB_SET_W-1:0] slot_set[0:DEPTH-1];
  reg [WTS_PORT_W-1:0] slot_port[0:DEPTH-1];
  reg [DEPTH-1:0] slot_live;
  reg [PTR_W-1:0] head_ptr;
  reg [PTR_W-1:0] tail_ptr;
  wire [PTR_W-1:0] newest_ptr = (tail_ptr == {PTR_W{1'b0}}) ? LAST_SLOT : tail_ptr - 1'b1;
  reg [COUNT_W-1:0] count;
  reg duplicate;
  reg [DEPTH-1:0] killed;
  integer slot;

  wire queue_full = (count == FULL_COUNT);
  wire queue_empty = (count == {COUNT_W{1'b0}});
  wire head_live = !queue_empty && slot_live[head_ptr];
  wire head_skip = !queue_empty && !slot_live[head_ptr];
  wire push_accept = push && !duplicate && !queue_full;
  wire head_advance = head_skip || (pop && head_live);

  assign push_fail  = push && !duplicate && queue_full;
  assign head_valid = head_live;
  assign head_key   = slot_key[head_ptr];
  assign head_set   = slot_set[head_ptr];
  assign head_port  = slot_port[head_ptr];

  // Merge with the newest request when it is for the same station and port
  always @(*) begin
    duplicate = slot_live[newest_ptr] && slot_key[newest_ptr] == push_key &&
        slot_port[newest_ptr] == push_port;
    killed = {DEPTH{1'b0}};
    probe_waiting = 1'b0;
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (slot_live[slot] && slot_key[slot] == probe_key) begin
        probe_waiting = 1'b1;
      end
      if (kill_all || (kill_key_valid && slot_key[slot] == kill_key)) begin
        killed[slot] = 1'b1;
      end
    end
  end

  // Store the request
  always @(posedge clk) begin
    if (push_accept) begin
      slot_key[tail_ptr]  <= push_key;
      slot_set[tail_ptr]  <= push_set;
      slot_port[tail_ptr] <= push_port;
    end
  end

  // Advance pointers, mark live slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live <= {DEPTH{1'b0}};
      head_ptr <= {PTR_W{1'b0}};
      tail_ptr <= {PTR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
    end else begin
      slot_live <= slot_live & ~killed;
      if (head_advance) begin
        slot_live[head_ptr] <= 1'b0;
        head_ptr <= (head_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : head_ptr + 1'b1;
      end
      if (push_accept) begin
        slot_live[tail_ptr] <= 1'b1;
        tail_ptr <= (tail_ptr == LAST_SLOT) ? {PTR_W{1'b0}} : tail_ptr + 1'b1;
      end
      if (push_accept && !head_advance) begin
        count <= count + 1'b1;
      end else if (head_advance && !push_accept) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
