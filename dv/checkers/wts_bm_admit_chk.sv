// Admission counter checker

module wts_bm_admit_chk #(
    parameter int NUM_PORTS = 12,
    parameter int NUM_CELLS = 8192,
    localparam int NUM_QUEUES = NUM_PORTS * 8,
    localparam int POOL_CELLS = NUM_CELLS - 3 * 2 * NUM_PORTS,
    localparam int MAX_FRAME_CELLS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [13:0] queue_cells[NUM_QUEUES],
    input logic [13:0] queue_descs[NUM_QUEUES],
    input logic [13:0] port_cells[NUM_PORTS],
    input logic [13:0] port_descs[NUM_PORTS],
    input logic [13:0] pool_sched_cells,
    input logic [13:0] pool_bulk_cells,
    input logic [13:0] pool_sched_descs,
    input logic [13:0] pool_bulk_descs,
    input logic [NUM_PORTS*14-1:0] csr_port_cell_limit,
    input logic [NUM_PORTS*14-1:0] csr_port_desc_limit,
    input logic [NUM_QUEUES*14-1:0] csr_class_cell_limit,
    input logic [NUM_QUEUES*14-1:0] csr_class_desc_limit,
    input logic [13:0] csr_sched_cell_reserve,
    input logic [13:0] csr_sched_desc_reserve
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Sum the classes of each port and the descriptors of all ports
  int class_cells[NUM_PORTS];
  int class_descs[NUM_PORTS];
  int all_port_descs;
  int pool_cells;
  int pool_descs;

  always_comb begin
    all_port_descs = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      class_cells[p] = 0;
      class_descs[p] = 0;
      for (int tc = 0; tc < 8; tc++) begin
        class_cells[p] += int'(queue_cells[8*p+tc]);
        class_descs[p] += int'(queue_descs[8*p+tc]);
      end
      all_port_descs += int'(port_descs[p]);
    end
    pool_cells = int'(pool_sched_cells) + int'(pool_bulk_cells);
    pool_descs = int'(pool_sched_descs) + int'(pool_bulk_descs);
  end

  // Whole pool. A counter that wrapped below zero breaks these bounds too.
  a_pool_cells :
  assert property (pool_cells <= POOL_CELLS)
  else
    $error(
        "wts_bm_admit: pool holds %0d scheduled + %0d bulk cells, above %0d",
        pool_sched_cells,
        pool_bulk_cells,
        POOL_CELLS
    );

  a_pool_descs :
  assert property (pool_descs <= NUM_CELLS)
  else
    $error(
        "wts_bm_admit: pool holds %0d scheduled + %0d bulk descriptors, above %0d",
        pool_sched_descs,
        pool_bulk_descs,
        NUM_CELLS
    );

  a_port_descs_sum :
  assert property (all_port_descs == pool_descs)
  else $error("wts_bm_admit: ports hold %0d descriptors, pools %0d", all_port_descs, pool_descs);

  // Per port and class
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    wire [13:0] cell_limit = csr_port_cell_limit[14*p+:14];
    wire [13:0] desc_limit = csr_port_desc_limit[14*p+:14];
    wire [13:0] cells = port_cells[p];
    wire [13:0] descs = port_descs[p];

    a_classes_cells :
    assert property (class_cells[p] == int'(cells))
    else
      $error(
          "wts_bm_admit: classes of port %0d hold %0d cells, the port %0d", p, class_cells[p], cells
      );

    a_classes_descs :
    assert property (class_descs[p] == int'(descs))
    else
      $error(
          "wts_bm_admit: classes of port %0d hold %0d descriptors, the port %0d",
          p,
          class_descs[p],
          descs
      );

    // A frame charges the pool once for all its copies, and the pool lets
    // go of a cell only after every copy has. A cut-through copy keeps its
    // port charge until its last beat, so each of the port's two read
    // contexts can hold up to a frame of 16 cells above the pool.
    a_port_in_pool :
    assert property (int'(cells) <= pool_cells + 2 * MAX_FRAME_CELLS)
    else $error("wts_bm_admit: port %0d holds %0d cells, the pool %0d", p, cells, pool_cells);

    // Only an admission raises a charge, and never past a limit that has
    // stood since the decision
    a_port_cell_limit :
    assert property ($past(
        $stable(cell_limit)
    ) && $stable(
        cell_limit
    ) && cell_limit != 0 && cells > $past(
        cells
    ) |-> cells <= cell_limit)
    else $error("wts_bm_admit: port %0d holds %0d cells, limit %0d", p, cells, cell_limit);

    a_port_desc_limit :
    assert property ($past(
        $stable(desc_limit)
    ) && $stable(
        desc_limit
    ) && desc_limit != 0 && descs > $past(
        descs
    ) |-> descs <= desc_limit)
    else $error("wts_bm_admit: port %0d holds %0d descriptors, limit %0d", p, descs, desc_limit);
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    wire [13:0] cell_limit = csr_class_cell_limit[14*q+:14];
    wire [13:0] desc_limit = csr_class_desc_limit[14*q+:14];
    wire [13:0] cells = queue_cells[q];
    wire [13:0] descs = queue_descs[q];

    a_queue_cell_limit :
    assert property ($past(
        $stable(cell_limit)
    ) && $stable(
        cell_limit
    ) && cell_limit != 0 && cells > $past(
        cells
    ) |-> cells <= cell_limit)
    else $error("wts_bm_admit: queue %0d holds %0d cells, limit %0d", q, cells, cell_limit);

    a_queue_desc_limit :
    assert property ($past(
        $stable(desc_limit)
    ) && $stable(
        desc_limit
    ) && desc_limit != 0 && descs > $past(
        descs
    ) |-> descs <= desc_limit)
    else $error("wts_bm_admit: queue %0d holds %0d descriptors, limit %0d", q, descs, desc_limit);
  end

  // Bulk stays out of the scheduled reserve
  wire [13:0] bulk_cell_room = (csr_sched_cell_reserve >= 14'(POOL_CELLS)) ?
      14'd0 : 14'(POOL_CELLS) - csr_sched_cell_reserve;
  wire [13:0] bulk_desc_room = (csr_sched_desc_reserve >= 14'(NUM_CELLS)) ?
      14'd0 : 14'(NUM_CELLS) - csr_sched_desc_reserve;

  a_bulk_cells :
  assert property ($past(
      $stable(csr_sched_cell_reserve)
  ) && $stable(
      csr_sched_cell_reserve
  ) && pool_bulk_cells > $past(
      pool_bulk_cells
  ) |-> pool_bulk_cells <= bulk_cell_room)
  else $error("wts_bm_admit: bulk pool holds %0d cells, room %0d", pool_bulk_cells, bulk_cell_room);

  a_bulk_descs :
  assert property ($past(
      $stable(csr_sched_desc_reserve)
  ) && $stable(
      csr_sched_desc_reserve
  ) && pool_bulk_descs > $past(
      pool_bulk_descs
  ) |-> pool_bulk_descs <= bulk_desc_room)
  else
    $error(
        "wts_bm_admit: bulk pool holds %0d descriptors, room %0d", pool_bulk_descs, bulk_desc_room
    );

endmodule

bind wts_bm_admit wts_bm_admit_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_CELLS(NUM_CELLS)
) u_wts_bm_admit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .queue_cells(queue_cells),
    .queue_descs(queue_descs),
    .port_cells(port_cells),
    .port_descs(port_descs),
    .pool_sched_cells(pool_sched_cells),
    .pool_bulk_cells(pool_bulk_cells),
    .pool_sched_descs(pool_sched_descs),
    .pool_bulk_descs(pool_bulk_descs),
    .csr_port_cell_limit(csr_port_cell_limit),
    .csr_port_desc_limit(csr_port_desc_limit),
    .csr_class_cell_limit(csr_class_cell_limit),
    .csr_class_desc_limit(csr_class_desc_limit),
    .csr_sched_cell_reserve(csr_sched_cell_reserve),
    .csr_sched_desc_reserve(csr_sched_desc_reserve)
);
