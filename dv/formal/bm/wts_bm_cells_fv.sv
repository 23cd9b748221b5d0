// Cell accounting formal harness

module wts_bm_cells_fv #(
    parameter  int NUM_PORTS   = 2,
    parameter  int NUM_CELLS   = 4,
    localparam int NUM_STREAMS = 2 * NUM_PORTS,
    localparam int CELL_W      = $clog2(NUM_CELLS),
    localparam int COUNT_W     = $clog2(NUM_CELLS + 1),
    localparam int KW          = 4,
    localparam int FW          = 5,
    localparam int STREAM_W    = 5
) (
    input logic clk,
    input logic want_reset,
    input logic want_alloc,
    input logic want_extend,
    input logic want_commit,
    input logic want_done,
    input logic want_drop,
    input logic want_return,
    input logic [KW-1:0] pick_copies,
    input logic pick_pool,
    input logic [CELL_W-1:0] pick_cell,
    input logic [KW-1:0] pick_num,
    input logic [CELL_W-1:0] pick_head,
    input logic [STREAM_W-1:0] pick_stream
);

  localparam [FW-1:0] ONE_CELL = FW'(1);
  localparam [FW-1:0] TWO_CELLS = FW'(2);

  logic rst_n;

  // Start in reset, and reset again at any time
  initial rst_n = 1'b0;

  always @(posedge clk) rst_n <= !want_reset;

  // Environment state per cell
  logic [NUM_CELLS-1:0] held;
  logic [NUM_CELLS-1:0] is_head;
  logic [NUM_CELLS-1:0] two_cells;
  logic [NUM_CELLS-1:0] cell_pool;
  logic [CELL_W-1:0] next_cell[NUM_CELLS];
  logic [KW-1:0] copies[NUM_CELLS];
  logic [KW-1:0] issued[NUM_CELLS];
  logic [KW-1:0] counted[NUM_CELLS];
  logic [NUM_STREAMS-1:0] stream_busy;

  // Frame being written
  logic build_valid;
  logic build_two;
  logic [CELL_W-1:0] build_head;
  logic [CELL_W-1:0] build_last;

  // Units around the release
  logic init_done;
  logic alloc_ready;
  logic [CELL_W-1:0] alloc_cell;
  logic [13:0] free_count;
  logic done_ready;
  logic return_ready;
  logic drop_job_done;
  logic [STREAM_W-1:0] drop_job_done_stream;
  logic share_rd_en;
  logic [CELL_W-1:0] share_rd_addr;
  logic [KW:0] share_rd_data;
  logic link_rd_en;
  logic [CELL_W-1:0] link_rd_addr;
  logic [CELL_W-1:0] link_rd_data;
  logic free_valid;
  logic [CELL_W-1:0] free_cell;
  logic free_direct;
  logic free_pool;
  logic walker_busy;

  // Allocate into the frame being written, one or two cells
  wire alloc_take = rst_n && want_alloc && alloc_ready && (!build_valid || !build_two);
  wire alloc_extend = alloc_take && build_valid;

  // Commit it with its copies, or return it unused when it has none
  wire commit = rst_n && init_done && want_commit && build_valid && !alloc_take;
  wire commit_unused = commit && pick_copies == '0;
  wire commit_kept = commit && !commit_unused;
  wire [CELL_W-1:0] build_second = next_cell[build_head];

  // A frame whose copies still hold every cell can take one more pass
  function automatic logic pass_ok(input logic [CELL_W-1:0] head);
    pass_ok = held[head] && is_head[head] && copies[head] != '0 && issued[head] != copies[head] &&
        (!two_cells[head] || issued[next_cell[head]] != copies[next_cell[head]]);
  endfunction

  // Finish a cell with some of its copies
  wire [KW:0] done_room = {1'b0, copies[pick_cell]} - {1'b0, issued[pick_cell]};
  wire done_valid = rst_n && init_done && want_done && done_ready && held[pick_cell] &&
      copies[pick_cell] != '0 && pick_num != '0 && {1'b0, pick_num} <= done_room;

  // Drop a copy at the queue head, one per stream at a time
  wire drop_valid = rst_n && init_done && want_drop && int'(pick_stream) < NUM_STREAMS &&
      !stream_busy[pick_stream] && pass_ok(
      pick_head
  ) && !(done_valid &&
         (pick_cell == pick_head || (two_cells[pick_head] && pick_cell == next_cell[pick_head])));

  // Walk a retired cut-through frame once more, or return an unused one
  wire counted_head_ok = pass_ok(
      pick_head
  ) && !(done_valid && (pick_cell == pick_head || (
                        two_cells[pick_head] && pick_cell == next_cell[pick_head]))) && !drop_valid;
  wire return_valid = rst_n && init_done && return_ready &&
      (commit_unused || (want_return && !commit && counted_head_ok));
  wire [CELL_W-1:0] return_head = commit_unused ? build_head : pick_head;
  wire [FW-1:0] return_cells =
      (commit_unused ? build_two : two_cells[pick_head]) ? TWO_CELLS : ONE_CELL;
  wire unused_blocked = commit_unused && !return_ready;

  wts_bm_free #(
      .NUM_CELLS(NUM_CELLS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_take(alloc_take),
      .alloc_ready(alloc_ready),
      .alloc_cell(alloc_cell),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_count(free_count)
  );

  wts_bm_release #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_CELLS(NUM_CELLS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .done_valid(done_valid),
      .done_cell(pick_cell),
      .done_copies(copies[pick_cell]),
      .done_num(pick_num),
      .done_pool(cell_pool[pick_cell]),
      .done_ready(done_ready),
      .drop_job_valid(drop_valid),
      .drop_job_head(pick_head),
      .drop_job_cells(two_cells[pick_head] ? TWO_CELLS : ONE_CELL),
      .drop_job_stream(pick_stream),
      .drop_job_done(drop_job_done),
      .drop_job_done_stream(drop_job_done_stream),
      .return_valid(return_valid),
      .return_head(return_head),
      .return_cells(return_cells),
      .return_counted(!commit_unused),
      .return_ready(return_ready),
      .share_rd_en(share_rd_en),
      .share_rd_addr(share_rd_addr),
      .share_rd_data(share_rd_data),
      .link_rd_en(link_rd_en),
      .link_rd_addr(link_rd_addr),
      .link_rd_data(link_rd_data),
      .free_valid(free_valid),
      .free_cell(free_cell),
      .free_direct(free_direct),
      .free_pool(free_pool),
      .walker_busy(walker_busy)
  );

  // Link and share records, written by the frame's writer and its commit
  wts_ram_1r1w #(
      .WIDTH(CELL_W),
      .DEPTH(NUM_CELLS)
  ) u_link_ram (
      .clk(clk),
      .rd_en(link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data),
      .wr_en(alloc_extend),
      .wr_addr(build_head),
      .wr_data(alloc_cell)
  );

  wts_ram_1r1w #(
      .WIDTH(KW + 1),
      .DEPTH(NUM_CELLS)
  ) u_share_ram (
      .clk(clk),
      .rd_en(share_rd_en),
      .rd_addr(share_rd_addr),
      .rd_data(share_rd_data),
      .wr_en(commit_kept),
      .wr_addr(build_head),
      .wr_data({pick_pool, pick_copies})
  );

  // Count stage of the release
  wire c0_valid = dut.c0_valid;
  wire [CELL_W-1:0] c0_cell = dut.c0_cell;
  wire c1_valid = dut.c1_valid;
  wire c1_direct = dut.c1_direct;
  wire [CELL_W-1:0] c1_cell = dut.c1_cell;
  wire [KW-1:0] c1_count = dut.c1_count;
  wire walk_emit = dut.walk_emit;
  wire [CELL_W-1:0] walk_current = dut.walk_current;
  wire [KW:0] counted_next = {1'b0, counted[c1_cell]} + {1'b0, c1_count};
  wire count_step = c1_valid && !c1_direct;

  // Track the frames and the passes of their copies
  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      is_head <= '0;
      two_cells <= '0;
      build_valid <= 1'b0;
      build_two <= 1'b0;
      stream_busy <= '0;
      for (int c = 0; c < NUM_CELLS; c++) begin
        copies[c]  <= '0;
        issued[c]  <= '0;
        counted[c] <= '0;
      end
    end else begin
      if (alloc_take && !build_valid) begin
        build_valid <= 1'b1;
        build_two   <= 1'b0;
        build_head  <= alloc_cell;
        build_last  <= alloc_cell;
      end else if (alloc_extend) begin
        build_two <= 1'b1;
        build_last <= alloc_cell;
        next_cell[build_head] <= alloc_cell;
      end else if (commit && !unused_blocked) begin
        build_valid <= 1'b0;
        is_head[build_head] <= commit_kept;
        two_cells[build_head] <= build_two;
        copies[build_head] <= pick_copies;
        cell_pool[build_head] <= pick_pool;
        if (build_two) begin
          copies[build_second] <= pick_copies;
          cell_pool[build_second] <= pick_pool;
        end
      end

      if (done_valid) begin
        issued[pick_cell] <= issued[pick_cell] + pick_num;
      end
      if (drop_valid || (return_valid && !commit_unused)) begin
        issued[pick_head] <= issued[pick_head] + 1'b1;
        if (two_cells[pick_head]) begin
          issued[next_cell[pick_head]] <= issued[next_cell[pick_head]] + 1'b1;
        end
      end
      if (drop_valid) begin
        stream_busy[pick_stream] <= 1'b1;
      end
      if (drop_job_done) begin
        stream_busy[drop_job_done_stream] <= 1'b0;
      end

      if (count_step) begin
        counted[c1_cell] <= counted_next[KW-1:0];
      end

      // Clear a cell's record when it is freed or handed out again
      if (free_valid) begin
        held[free_cell] <= 1'b0;
        is_head[free_cell] <= 1'b0;
        copies[free_cell] <= '0;
        issued[free_cell] <= '0;
        counted[free_cell] <= '0;
      end
      if (alloc_take) begin
        held[alloc_cell] <= 1'b1;
        is_head[alloc_cell] <= 1'b0;
        two_cells[alloc_cell] <= 1'b0;
        copies[alloc_cell] <= '0;
        issued[alloc_cell] <= '0;
        counted[alloc_cell] <= '0;
      end
    end
  end

  logic [COUNT_W-1:0] held_count;

  always_comb begin
    held_count = '0;
    for (int c = 0; c < NUM_CELLS; c++) held_count = held_count + COUNT_W'(held[c]);
  end

  // Check conservation, the zero crossing and that free cells are unused
  always @(posedge clk) begin
    if (rst_n) begin
      a_conservation : assert (free_count + 14'(held_count) == 14'(NUM_CELLS));
      a_alloc_free_cell : assert (!alloc_take || !held[alloc_cell]);
      a_free_held : assert (!free_valid || held[free_cell]);
      a_count_bound : assert (!count_step || counted_next <= {1'b0, copies[c1_cell]});
      a_free_at_zero :
      assert (!(free_valid && !free_direct) || counted_next == {1'b0, copies[c1_cell]});
      a_zero_frees :
      assert (!(count_step && counted_next == {1'b0, copies[c1_cell]}) || free_valid);
      a_direct_unused : assert (!(free_valid && free_direct) || copies[free_cell] == '0);
      a_free_unreferenced :
      assert (!free_valid || free_direct || issued[free_cell] == counted_next[KW-1:0]);
      a_count_held : assert (!c0_valid || held[c0_cell]);
      a_walk_held : assert (!walk_emit || held[walk_current]);
    end
  end

  // Reach a shared finish, a walked two-cell frame, a direct free and a
  // reused cell
  always @(posedge clk) begin
    if (rst_n) begin
      c_group_free : cover (free_valid && !free_direct && c1_count > KW'(1));
      c_walk_second : cover (walk_emit && !dut.walk_direct && dut.walk_from_ram);
      c_direct_free : cover (free_valid && free_direct);
      c_reuse : cover (alloc_take && u_free.free_from_fifo);
    end
  end

endmodule
