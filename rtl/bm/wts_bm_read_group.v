// Buffer shared-read group

module wts_bm_read_group (
    ctx_active,
    ctx_silent,
    ctx_cell,
    ctx_slot,
    ctx_edit,
    hs_live,
    rd_eligible,
    rd_fire,
    rd_grant,
    rd_cell_end,
    rd_take,
    rd_done,
    rd_done_count
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;

  `include "wts_defs.vh"
  `include "wts_bm.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer CELL_W = (NUM_CELLS > 1) ? $clog2(NUM_CELLS) : 1;
  localparam integer KW = WTS_BM_COPIES_W;
  localparam integer SLOT_W = WTS_BM_BEAT_IDX_W;

  input wire [NUM_STREAMS-1:0] ctx_active;
  input wire [NUM_STREAMS-1:0] ctx_silent;
  input wire [NUM_STREAMS * CELL_W-1:0] ctx_cell;
  input wire [NUM_STREAMS * SLOT_W-1:0] ctx_slot;
  input wire [NUM_STREAMS * WTS_EDIT_W-1:0] ctx_edit;
  input wire [NUM_STREAMS-1:0] hs_live;
  input wire [NUM_STREAMS-1:0] rd_eligible;
  input wire rd_fire;
  input wire [NUM_STREAMS-1:0] rd_grant;
  input wire rd_cell_end;
  output reg [NUM_STREAMS-1:0] rd_take;
  output wire rd_done;
  output reg [KW-1:0] rd_done_count;

  integer s;
  integer t;

  // Contexts that wait for the same beat: the same cell and beat index, so
  // the same frame, with the same edit bits, both reading with output
  reg [NUM_STREAMS-1:0] ctx_same[0:NUM_STREAMS-1];

  // Compare each pair once and use the result both ways
  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      ctx_same[s][s] = 1'b0;
      for (t = s + 1; t < NUM_STREAMS; t = t + 1) begin
        ctx_same[s][t] = ctx_active[s] && ctx_active[t] && !ctx_silent[s] && !ctx_silent[t] &&
            (ctx_cell[s*CELL_W+:CELL_W] == ctx_cell[t*CELL_W+:CELL_W]) &&
            (ctx_slot[s*SLOT_W+:SLOT_W] == ctx_slot[t*SLOT_W+:SLOT_W]) &&
            (ctx_edit[s*WTS_EDIT_W+:WTS_EDIT_W] == ctx_edit[t*WTS_EDIT_W+:WTS_EDIT_W]);
        ctx_same[t][s] = ctx_same[s][t];
      end
    end
  end

  // Every context that waits for the beat of the granted context and may
  // read now takes the beat too. The comparisons run on the registered
  // positions beside the arbitration, so the grant only selects a row. A
  // context that may not read now (no credit, waiting for a link, held at
  // its limit) stays where it is and reads on with reads of its own, and
  // meets the others again only if they stand at its beat.
  reg [NUM_STREAMS-1:0] rd_match;

  always @(*) begin
    for (s = 0; s < NUM_STREAMS; s = s + 1) begin
      rd_match[s] = |(ctx_same[s] & rd_grant);
      rd_take[s]  = rd_fire && (rd_grant[s] || (rd_match[s] && rd_eligible[s]));
    end
  end

  // Count the takers that are not held for each possible grant, beside the
  // arbitration. The grant then only selects a count, which keeps the
  // 24-input count off the path from the grant to the done FIFO.
  reg [NUM_STREAMS-1:0] row_finishers[0:NUM_STREAMS-1];
  reg [KW-1:0] row_count[0:NUM_STREAMS-1];
  reg [NUM_STREAMS-1:0] row_any;

  always @(*) begin
    for (t = 0; t < NUM_STREAMS; t = t + 1) begin
      row_count[t] = {KW{1'b0}};
      for (s = 0; s < NUM_STREAMS; s = s + 1) begin
        row_finishers[t][s] = ((s == t) || (ctx_same[s][t] && rd_eligible[s])) && !hs_live[s];
        row_count[t] = row_count[t] + {{(KW - 1) {1'b0}}, row_finishers[t][s]};
      end
      row_any[t] = |row_finishers[t];
    end
  end

  // Select the count of the granted row
  always @(*) begin
    rd_done_count = {KW{1'b0}};
    for (t = 0; t < NUM_STREAMS; t = t + 1) begin
      rd_done_count = rd_done_count | (row_count[t] & {KW{rd_grant[t]}});
    end
  end

  // Finish the cell once its last beat is read, for every taker that is not
  // held, in one count
  assign rd_done = rd_cell_end && (|(row_any & rd_grant));

endmodule
