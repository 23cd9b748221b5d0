// Free list formal harness

module wts_bm_free_fv #(
    parameter  int NUM_CELLS = 16,
    localparam int CELL_W    = $clog2(NUM_CELLS),
    localparam int COUNT_W   = $clog2(NUM_CELLS + 1),
    localparam int SLOTS     = NUM_CELLS + 3
) (
    input logic clk,
    input logic want_alloc,
    input logic want_free,
    input logic want_reset,
    input logic [CELL_W-1:0] pick
);

  `include "wts_bm.vh"

  localparam [WTS_BM_COUNT_W-1:0] ALL_CELLS = WTS_BM_COUNT_W'(NUM_CELLS);

  logic rst_n;
  logic [NUM_CELLS-1:0] held;
  logic alloc_ready;
  logic [CELL_W-1:0] alloc_cell;
  logic [WTS_BM_COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] held_count;

  // Allocate only when ready, and return only held cells
  wire alloc_take = rst_n && want_alloc && alloc_ready;
  wire free_valid = rst_n && want_free && held[pick];

  // Start in reset, and reset again at any time
  initial rst_n = 1'b0;

  always @(posedge clk) rst_n <= !want_reset;

  wts_bm_free #(
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_take(alloc_take),
      .alloc_ready(alloc_ready),
      .alloc_cell(alloc_cell),
      .free_valid(free_valid),
      .free_cell(pick),
      .free_count(free_count)
  );

  // Track the cells handed out
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= (held | (alloc_take ? (NUM_CELLS'(1) << alloc_cell) : '0)) &
          ~(free_valid ? (NUM_CELLS'(1) << pick) : '0);
    end
  end

  always_comb begin
    held_count = '0;
    for (int c = 0; c < NUM_CELLS; c++) held_count = held_count + COUNT_W'(held[c]);
  end

  // Check hand-out, conservation and readiness
  always @(posedge clk) begin
    if (rst_n) begin
      a_no_duplicate : assert (!alloc_take || !held[alloc_cell]);
      a_conservation : assert (free_count + WTS_BM_COUNT_W'(held_count) == ALL_CELLS);
      a_ready_when_free : assert (free_count == '0 || alloc_ready);
    end
  end

  // Read the free FIFO state
  wire [COUNT_W-1:0] next_new = dut.free_next_new;
  wire [CELL_W-1:0] write_pointer = dut.u_free_fifo.fifo_wr_ptr;
  wire [CELL_W-1:0] read_pointer = dut.u_free_fifo.fifo_rd_ptr;
  wire [COUNT_W-1:0] fifo_count = dut.u_free_fifo.fifo_count;
  wire [COUNT_W-1:0] ram_count = dut.u_free_fifo.fifo_ram_count;
  wire ram_read = dut.u_free_fifo.fifo_read_s1;
  wire [1:0] prefetch_level = dut.u_free_fifo.fifo_prefetch_level;

  // List every FIFO slot, RAM words first
  logic [SLOTS-1:0] slot_valid;
  logic [CELL_W-1:0] slot_cell[SLOTS];

  for (genvar slot = 0; slot < NUM_CELLS; slot++) begin : g_ram_slot
    wire [CELL_W-1:0] offset = CELL_W'(slot) - read_pointer;
    assign slot_valid[slot] = (COUNT_W'(offset) < ram_count);
    assign slot_cell[slot]  = dut.u_free_fifo.u_ram.g_behavioural.mem[slot];
  end

  assign slot_valid[NUM_CELLS] = ram_read;
  assign slot_cell[NUM_CELLS] = dut.u_free_fifo.u_ram.g_behavioural.rd_data_q;
  assign slot_valid[NUM_CELLS+1] = (prefetch_level >= 2'd1);
  assign slot_cell[NUM_CELLS+1] = dut.u_free_fifo.fifo_head;
  assign slot_valid[NUM_CELLS+2] = (prefetch_level == 2'd2);
  assign slot_cell[NUM_CELLS+2] = dut.u_free_fifo.fifo_second;

  // Keep the FIFO counts, pointers and buffer level consistent. These and the
  // slot invariants below make the proof close by induction at depth 2, and
  // each is proved like the properties above.
  always @(posedge clk) begin
    if (rst_n) begin
      a_new_bound : assert (next_new <= COUNT_W'(NUM_CELLS));
      a_level_bound : assert (prefetch_level <= 2'd2);
      a_read_room : assert (!ram_read || prefetch_level <= 2'd1);
      a_count_split :
      assert (fifo_count == ram_count + COUNT_W'(ram_read) + COUNT_W'(prefetch_level));
      a_ram_pointers : assert (write_pointer == read_pointer + ram_count[CELL_W-1:0]);
      a_no_bubble :
      assert ((ram_count == '0 && !ram_read) || COUNT_W'(prefetch_level) + COUNT_W'(ram_read) == 2);
    end
  end

  // Never list a cell in two FIFO slots
  for (genvar first = 0; first < SLOTS; first++) begin : g_first
    for (genvar second = first + 1; second < SLOTS; second++) begin : g_second
      wire clash = slot_valid[first] && slot_valid[second] && slot_cell[first] == slot_cell[second];

      always @(posedge clk) begin
        if (rst_n) begin
          a_distinct : assert (!clash);
        end
      end
    end
  end

  // Place every cell in exactly one of: never used, listed in the FIFO, held
  for (genvar c = 0; c < NUM_CELLS; c++) begin : g_owner
    logic listed;
    wire  never_used = (COUNT_W'(c) >= next_new);

    always_comb begin
      listed = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        listed = listed || (slot_valid[slot] && slot_cell[slot] == CELL_W'(c));
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        a_one_owner : assert ({listed, never_used, held[c]} inside {3'b100, 3'b010, 3'b001});
      end
    end
  end

  // Reach a full hand-out, a take under a RAM read, a deep list and a reset
  always @(posedge clk) begin
    if (rst_n) begin
      c_all_held : cover (held == '1);
      c_take_during_read : cover (alloc_take && ram_read && prefetch_level == 2'd1);
      c_list_deep : cover (ram_count == COUNT_W'(4));
      c_reset_while_held : cover (want_reset && held_count == COUNT_W'(4));
    end
  end

endmodule
