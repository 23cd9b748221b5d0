// Statistics counters

module wts_csr_stat (
    clk,
    rst_n,
    access_valid,
    access_write,
    access_addr,
    access_done,
    access_rdata,
    access_err,
    rx_stat_valid,
    rx_stat,
    tx_stat_valid,
    tx_stat,
    bm_drop_valid,
    bm_drop,
    psfp_stat_valid,
    psfp_stat,
    frer_stat_valid,
    frer_stat,
    fdb_learn_fail,
    tas_overrun_valid,
    tas_overrun_port,
    tas_overrun_class,
    stat_init_done
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"

  localparam integer PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer DROP_DEPTH = NUM_PORTS * WTS_STAT_REASON_SLOTS;
  localparam integer DROP_ADDR_W = $clog2(DROP_DEPTH);
  localparam integer FILTER_ADDR_W = $clog2(WTS_STAT_FILTERS);
  localparam integer SLOT_W = 7;
  localparam integer OCTET_W = WTS_LEN_W + 1;
  localparam [SLOT_W-1:0] DROP_SLOT = WTS_STAT_DROP_BASE[9:3];
  localparam [SLOT_W-1:0] QUEUE_SLOT = WTS_STAT_QUEUE_DROP_BASE[9:3];
  localparam [SLOT_W-1:0] OVERRUN_SLOT = WTS_STAT_TX_OVERRUN_BASE[9:3];
  localparam [SLOT_W-1:0] NUM_REASON_SLOTS = WTS_NUM_REASONS[SLOT_W-1:0];
  localparam [SLOT_W-1:0] NUM_TC_SLOTS = WTS_NUM_TC[SLOT_W-1:0];
  localparam [6:0] PORT_LIMIT = NUM_PORTS[6:0];
  localparam [3:0] FRER_KIND_LIMIT = WTS_STAT_FRER_KINDS[3:0];
  localparam integer FRER_INDEX_W = $clog2(WTS_STAT_FRER_INDICES);
  localparam [2:0] FILTER_SLOT_LIMIT = 3'd5;
  localparam [WTS_PORT_W-1:0] EVENT_PORT_LIMIT = NUM_PORTS[WTS_PORT_W-1:0];
  localparam integer QUEUE_ADDR_W = PORT_IDX_W + WTS_TC_W;
  localparam integer OVERRUN_DEPTH = NUM_PORTS * WTS_NUM_TC;
  localparam integer OVERRUN_ADDR_W = $clog2(OVERRUN_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire access_valid;
  input wire access_write;
  // The front end answers unaligned addresses itself
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_AXI_ADDR_W-1:0] access_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg access_done;
  output reg [WTS_AXI_DATA_W-1:0] access_rdata;
  output reg access_err;
  input wire rx_stat_valid;
  input wire [WTS_RXS_W-1:0] rx_stat;
  input wire tx_stat_valid;
  input wire [WTS_TXS_W-1:0] tx_stat;
  input wire bm_drop_valid;
  input wire [WTS_DROPS_W-1:0] bm_drop;
  input wire psfp_stat_valid;
  input wire [WTS_PSFPS_W-1:0] psfp_stat;
  input wire frer_stat_valid;
  input wire [WTS_FRERS_W-1:0] frer_stat;
  input wire fdb_learn_fail;
  input wire tas_overrun_valid;
  input wire [WTS_PORT_W-1:0] tas_overrun_port;
  input wire [WTS_TC_W-1:0] tas_overrun_class;
  output wire stat_init_done;

  reg rx_valid_q;
  reg [WTS_RXS_W-1:0] rx_q;
  reg tx_valid_q;
  reg [WTS_TXS_W-1:0] tx_q;
  reg drop_frame_q;
  reg [NUM_PORTS-1:0] drop_queue_q;
  // Copy drop reasons are not counted, and the mask and classes of ports
  // above NUM_PORTS are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WTS_DROPS_W-1:0] drop_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg psfp_valid_q;
  reg [WTS_PSFPS_W-1:0] psfp_q;
  reg frer_valid_q;
  reg [WTS_FRERS_W-1:0] frer_q;
  reg learn_fail_q;
  reg overrun_valid_q;
  reg [PORT_IDX_W-1:0] overrun_port_q;
  reg [WTS_TC_W-1:0] overrun_class_q;

  // Register the event inputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_q <= 1'b0;
      tx_valid_q <= 1'b0;
      drop_frame_q <= 1'b0;
      drop_queue_q <= {NUM_PORTS{1'b0}};
      psfp_valid_q <= 1'b0;
      frer_valid_q <= 1'b0;
      learn_fail_q <= 1'b0;
      overrun_valid_q <= 1'b0;
    end else begin
      rx_valid_q <= rx_stat_valid && (rx_stat[WTS_RXS_PORT_LSB+:WTS_PORT_W] < EVENT_PORT_LIMIT);
      tx_valid_q <= tx_stat_valid && (tx_stat[WTS_TXS_PORT_LSB+:WTS_PORT_W] < EVENT_PORT_LIMIT);
      drop_frame_q <= bm_drop_valid && bm_drop[WTS_DROPS_FRAME_LSB] &&
          (bm_drop[WTS_DROPS_PORT_LSB+:WTS_PORT_W] < EVENT_PORT_LIMIT);
      drop_queue_q <= {NUM_PORTS{bm_drop_valid}} & bm_drop[WTS_DROPS_QMASK_LSB+:NUM_PORTS];
      psfp_valid_q <= psfp_stat_valid;
      frer_valid_q <= frer_stat_valid;
      learn_fail_q <= fdb_learn_fail;
      overrun_valid_q <= tas_overrun_valid && (tas_overrun_port < EVENT_PORT_LIMIT);
    end
  end

  always @(posedge clk) begin
    rx_q <= rx_stat;
    tx_q <= tx_stat;
    drop_q <= bm_drop;
    psfp_q <= psfp_stat;
    frer_q <= frer_stat;
    overrun_port_q <= tas_overrun_port[0+:PORT_IDX_W];
    overrun_class_q <= tas_overrun_class;
  end

  // Split events into lanes
  wire [PORT_IDX_W-1:0] rx_port = rx_q[WTS_RXS_PORT_LSB+:PORT_IDX_W];
  wire [OCTET_W-1:0] rx_octets = {1'b0, rx_q[WTS_RXS_LEN_LSB+:WTS_LEN_W]} + WTS_FCS_BYTES[OCTET_W-1:0];
  wire [PORT_IDX_W-1:0] tx_port = tx_q[WTS_TXS_PORT_LSB+:PORT_IDX_W];
  wire tx_discard = tx_q[WTS_TXS_DISCARD_LSB];
  wire tx_good = !tx_q[WTS_TXS_ERR_LSB] && !tx_discard;
  wire tx_bad = tx_q[WTS_TXS_ERR_LSB] && !tx_discard;
  wire [OCTET_W-1:0] tx_octets = {1'b0, tx_q[WTS_TXS_LEN_LSB+:WTS_LEN_W]} + WTS_FCS_BYTES[OCTET_W-1:0];
  wire [DROP_ADDR_W-1:0] drop_addr = {
    drop_q[WTS_DROPS_PORT_LSB+:PORT_IDX_W], drop_q[WTS_DROPS_REASON_LSB+:WTS_REASON_W]
  };
  wire [FILTER_ADDR_W-1:0] filter_addr = psfp_q[WTS_PSFPS_FILTER_LSB+:FILTER_ADDR_W];
  // Split a FRER word into one event per counter kind
  wire frer_gen_q = frer_valid_q && frer_q[WTS_FRERS_GEN_LSB];
  wire frer_rcv_q = frer_valid_q && frer_q[WTS_FRERS_RCV_LSB];
  wire [3:0] frer_kind_q = frer_q[WTS_FRERS_KIND_LSB+:4];
  wire [WTS_FRERS_HANDLE_W-1:0] frer_handle = frer_q[WTS_FRERS_HANDLE_LSB+:WTS_FRERS_HANDLE_W];
  wire [FRER_INDEX_W-1:0] frer_index = frer_q[WTS_FRERS_INDEX_LSB+:FRER_INDEX_W];
  wire [WTS_FRERS_LOST_W-1:0] frer_lost = frer_q[WTS_FRERS_LOST_LSB+:WTS_FRERS_LOST_W];
  reg [WTS_STAT_FRER_KINDS-1:0] frer_hit;

  always @(*) begin
    frer_hit = {WTS_STAT_FRER_KINDS{1'b0}};
    frer_hit[WTS_FRER_GEN_FRAME] = frer_gen_q;
    frer_hit[WTS_FRER_PASSED] = frer_rcv_q && (frer_kind_q == WTS_FRER_PASSED);
    frer_hit[WTS_FRER_DISCARDED] = frer_rcv_q && (frer_kind_q == WTS_FRER_DISCARDED);
    frer_hit[WTS_FRER_OUT_OF_ORDER] = frer_rcv_q && frer_q[WTS_FRERS_OOO_LSB];
    frer_hit[WTS_FRER_ROGUE] = frer_rcv_q && (frer_kind_q == WTS_FRER_ROGUE);
    frer_hit[WTS_FRER_LOST] = frer_rcv_q && (frer_lost != {WTS_FRERS_LOST_W{1'b0}});
    frer_hit[WTS_FRER_TAGLESS] = frer_rcv_q && (frer_kind_q == WTS_FRER_TAGLESS);
    frer_hit[WTS_FRER_RESET] = frer_rcv_q && frer_q[WTS_FRERS_RESET_LSB];
    frer_hit[WTS_FRER_LATENT_ERROR] = frer_rcv_q && frer_q[WTS_FRERS_LATENT_LSB];
    frer_hit[WTS_FRER_LATENT_RESET] = frer_rcv_q && frer_q[WTS_FRERS_LATENT_RESET_LSB];
  end

  wire [OVERRUN_ADDR_W-1:0] overrun_addr = {overrun_port_q, overrun_class_q};

  reg lane_read_valid[0:WTS_CNT_LANES-1];
  reg [WTS_CNT_ADDR_W-1:0] lane_read_addr;
  wire [WTS_CNT_LANES-1:0] lane_read_ack;
  wire [WTS_CNT_W-1:0] lane_read_data[0:WTS_CNT_LANES-1];
  wire [WTS_CNT_LANES-1:0] lane_init_done;

  // Receive lanes
  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_rx_frames (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_GOOD_LSB]),
      .event_addr(rx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_RX_FRAMES]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_RX_FRAMES]),
      .read_data(lane_read_data[WTS_LANE_RX_FRAMES]),
      .init_done(lane_init_done[WTS_LANE_RX_FRAMES])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(OCTET_W)
  ) u_rx_octets (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_GOOD_LSB]),
      .event_addr(rx_port),
      .event_inc(rx_octets),
      .read_valid(lane_read_valid[WTS_LANE_RX_OCTETS]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_RX_OCTETS]),
      .read_data(lane_read_data[WTS_LANE_RX_OCTETS]),
      .init_done(lane_init_done[WTS_LANE_RX_OCTETS])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_rx_fcs (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_FCS_LSB]),
      .event_addr(rx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_RX_FCS]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_RX_FCS]),
      .read_data(lane_read_data[WTS_LANE_RX_FCS]),
      .init_done(lane_init_done[WTS_LANE_RX_FCS])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_rx_runts (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_RUNT_LSB]),
      .event_addr(rx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_RX_RUNTS]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_RX_RUNTS]),
      .read_data(lane_read_data[WTS_LANE_RX_RUNTS]),
      .init_done(lane_init_done[WTS_LANE_RX_RUNTS])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_rx_oversize (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_OVERSIZE_LSB]),
      .event_addr(rx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_RX_OVERSIZE]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_RX_OVERSIZE]),
      .read_data(lane_read_data[WTS_LANE_RX_OVERSIZE]),
      .init_done(lane_init_done[WTS_LANE_RX_OVERSIZE])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_rx_macerr (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_MACERR_LSB]),
      .event_addr(rx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_RX_MACERR]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_RX_MACERR]),
      .read_data(lane_read_data[WTS_LANE_RX_MACERR]),
      .init_done(lane_init_done[WTS_LANE_RX_MACERR])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_rx_overflow (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_OVERFLOW_LSB]),
      .event_addr(rx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_RX_OVERFLOW]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_RX_OVERFLOW]),
      .read_data(lane_read_data[WTS_LANE_RX_OVERFLOW]),
      .init_done(lane_init_done[WTS_LANE_RX_OVERFLOW])
  );

  // Transmit lanes
  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_tx_frames (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(tx_valid_q && tx_good),
      .event_addr(tx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_TX_FRAMES]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_TX_FRAMES]),
      .read_data(lane_read_data[WTS_LANE_TX_FRAMES]),
      .init_done(lane_init_done[WTS_LANE_TX_FRAMES])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(OCTET_W)
  ) u_tx_octets (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(tx_valid_q && tx_good),
      .event_addr(tx_port),
      .event_inc(tx_octets),
      .read_valid(lane_read_valid[WTS_LANE_TX_OCTETS]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_TX_OCTETS]),
      .read_data(lane_read_data[WTS_LANE_TX_OCTETS]),
      .init_done(lane_init_done[WTS_LANE_TX_OCTETS])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_tx_errors (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(tx_valid_q && tx_bad),
      .event_addr(tx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_TX_ERRORS]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_TX_ERRORS]),
      .read_data(lane_read_data[WTS_LANE_TX_ERRORS]),
      .init_done(lane_init_done[WTS_LANE_TX_ERRORS])
  );

  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_tx_discards (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(tx_valid_q && tx_discard),
      .event_addr(tx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_TX_DISCARDS]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_TX_DISCARDS]),
      .read_data(lane_read_data[WTS_LANE_TX_DISCARDS]),
      .init_done(lane_init_done[WTS_LANE_TX_DISCARDS])
  );

  // Frames dropped while receive is disabled
  wts_csr_counter #(
      .DEPTH(NUM_PORTS),
      .INC_W(1)
  ) u_port_down (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(rx_valid_q && rx_q[WTS_RXS_DOWN_LSB]),
      .event_addr(rx_port),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_PORT_DOWN]),
      .read_addr(lane_read_addr[0+:PORT_IDX_W]),
      .read_ack(lane_read_ack[WTS_LANE_PORT_DOWN]),
      .read_data(lane_read_data[WTS_LANE_PORT_DOWN]),
      .init_done(lane_init_done[WTS_LANE_PORT_DOWN])
  );

  // Frame drops per ingress port and reason. The drop and FRER sources can
  // send an event for a new counter in every cycle, which one RAM read port
  // cannot serve together with management reads, so these two engines answer
  // reads from a copy of their RAM.
  wts_csr_counter #(
      .DEPTH    (DROP_DEPTH),
      .INC_W    (1),
      .STORE    (WTS_CNT_STORE_FIFO),
      .ENTRIES  (WTS_CNT_FIFO_DEEP),
      .READ_PORT(WTS_CNT_READ_COPY)
  ) u_drops (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(drop_frame_q),
      .event_addr(drop_addr),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_DROP]),
      .read_addr(lane_read_addr[0+:DROP_ADDR_W]),
      .read_ack(lane_read_ack[WTS_LANE_DROP]),
      .read_data(lane_read_data[WTS_LANE_DROP]),
      .init_done(lane_init_done[WTS_LANE_DROP])
  );

  // Copy drops, one bank per egress port so that one event can count a copy
  // on every port in the same cycle
  wire [NUM_PORTS-1:0] queue_read_ack;
  wire [NUM_PORTS*WTS_CNT_W-1:0] queue_read_data;
  wire [NUM_PORTS-1:0] queue_init_done;
  wire [PORT_IDX_W-1:0] queue_read_port = lane_read_addr[WTS_TC_W+:PORT_IDX_W];
  reg [WTS_CNT_W-1:0] queue_data_sel;
  integer bank;

  genvar g;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_queue_drops
      wts_csr_counter #(
          .DEPTH(WTS_NUM_TC),
          .INC_W(1)
      ) u_queue_drops (
          .clk(clk),
          .rst_n(rst_n),
          .event_valid(drop_queue_q[g]),
          .event_addr(drop_q[WTS_DROPS_QTC_LSB+g*WTS_TC_W+:WTS_TC_W]),
          .event_inc(1'b1),
          .read_valid(lane_read_valid[WTS_LANE_QUEUE_DROP] &&
                      (queue_read_port == g[PORT_IDX_W-1:0])),
          .read_addr(lane_read_addr[0+:WTS_TC_W]),
          .read_ack(queue_read_ack[g]),
          .read_data(queue_read_data[g*WTS_CNT_W+:WTS_CNT_W]),
          .init_done(queue_init_done[g])
      );
    end
  endgenerate

  always @(*) begin
    queue_data_sel = {WTS_CNT_W{1'b0}};
    for (bank = 0; bank < NUM_PORTS; bank = bank + 1) begin
      queue_data_sel = queue_data_sel |
          ({WTS_CNT_W{queue_read_ack[bank]}} & queue_read_data[bank*WTS_CNT_W+:WTS_CNT_W]);
    end
  end

  assign lane_read_ack[WTS_LANE_QUEUE_DROP]  = |queue_read_ack;
  assign lane_read_data[WTS_LANE_QUEUE_DROP] = queue_data_sel;
  assign lane_init_done[WTS_LANE_QUEUE_DROP] = &queue_init_done;

  // Stream filter lanes
  wts_csr_counter #(
      .DEPTH  (WTS_STAT_FILTERS),
      .INC_W  (1),
      .STORE  (WTS_CNT_STORE_FIFO),
      .ENTRIES(WTS_CNT_FIFO_DEPTH)
  ) u_filter_matching (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(psfp_valid_q && psfp_q[WTS_PSFPS_MATCH_LSB]),
      .event_addr(filter_addr),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_MATCHING]),
      .read_addr(lane_read_addr[0+:FILTER_ADDR_W]),
      .read_ack(lane_read_ack[WTS_LANE_MATCHING]),
      .read_data(lane_read_data[WTS_LANE_MATCHING]),
      .init_done(lane_init_done[WTS_LANE_MATCHING])
  );

  wts_csr_counter #(
      .DEPTH  (WTS_STAT_FILTERS),
      .INC_W  (1),
      .STORE  (WTS_CNT_STORE_FIFO),
      .ENTRIES(WTS_CNT_FIFO_DEPTH)
  ) u_filter_passing (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(psfp_valid_q && psfp_q[WTS_PSFPS_PASS_LSB]),
      .event_addr(filter_addr),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_PASSING]),
      .read_addr(lane_read_addr[0+:FILTER_ADDR_W]),
      .read_ack(lane_read_ack[WTS_LANE_PASSING]),
      .read_data(lane_read_data[WTS_LANE_PASSING]),
      .init_done(lane_init_done[WTS_LANE_PASSING])
  );

  wts_csr_counter #(
      .DEPTH  (WTS_STAT_FILTERS),
      .INC_W  (1),
      .STORE  (WTS_CNT_STORE_FIFO),
      .ENTRIES(WTS_CNT_FIFO_DEPTH)
  ) u_filter_gate_drop (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(psfp_valid_q && psfp_q[WTS_PSFPS_GATE_DROP_LSB]),
      .event_addr(filter_addr),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_GATE_DROP]),
      .read_addr(lane_read_addr[0+:FILTER_ADDR_W]),
      .read_ack(lane_read_ack[WTS_LANE_GATE_DROP]),
      .read_data(lane_read_data[WTS_LANE_GATE_DROP]),
      .init_done(lane_init_done[WTS_LANE_GATE_DROP])
  );

  wts_csr_counter #(
      .DEPTH  (WTS_STAT_FILTERS),
      .INC_W  (1),
      .STORE  (WTS_CNT_STORE_FIFO),
      .ENTRIES(WTS_CNT_FIFO_DEPTH)
  ) u_filter_sdu_drop (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(psfp_valid_q && psfp_q[WTS_PSFPS_SDU_DROP_LSB]),
      .event_addr(filter_addr),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_SDU_DROP]),
      .read_addr(lane_read_addr[0+:FILTER_ADDR_W]),
      .read_ack(lane_read_ack[WTS_LANE_SDU_DROP]),
      .read_data(lane_read_data[WTS_LANE_SDU_DROP]),
      .init_done(lane_init_done[WTS_LANE_SDU_DROP])
  );

  wts_csr_counter #(
      .DEPTH  (WTS_STAT_FILTERS),
      .INC_W  (1),
      .STORE  (WTS_CNT_STORE_FIFO),
      .ENTRIES(WTS_CNT_FIFO_DEPTH)
  ) u_filter_meter_drop (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(psfp_valid_q && psfp_q[WTS_PSFPS_METER_DROP_LSB]),
      .event_addr(filter_addr),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_METER_DROP]),
      .read_addr(lane_read_addr[0+:FILTER_ADDR_W]),
      .read_ack(lane_read_ack[WTS_LANE_METER_DROP]),
      .read_data(lane_read_data[WTS_LANE_METER_DROP]),
      .init_done(lane_init_done[WTS_LANE_METER_DROP])
  );

  // Replication and elimination lanes, one per counter kind
  genvar frer_lane;

  generate
    for (frer_lane = 0; frer_lane < WTS_STAT_FRER_KINDS; frer_lane = frer_lane + 1) begin : g_frer
      if (frer_lane == WTS_FRER_GEN_FRAME) begin : g_gen
        wts_csr_counter #(
            .DEPTH    (WTS_NUM_HANDLES),
            .INC_W    (1),
            .STORE    (WTS_CNT_STORE_FIFO),
            .ENTRIES  (WTS_CNT_FIFO_DEEP),
            .READ_PORT(WTS_CNT_READ_COPY)
        ) u_frer (
            .clk(clk),
            .rst_n(rst_n),
            .event_valid(frer_hit[frer_lane]),
            .event_addr(frer_handle),
            .event_inc(1'b1),
            .read_valid(lane_read_valid[WTS_LANE_FRER+frer_lane]),
            .read_addr(lane_read_addr[0+:WTS_FRERS_HANDLE_W]),
            .read_ack(lane_read_ack[WTS_LANE_FRER+frer_lane]),
            .read_data(lane_read_data[WTS_LANE_FRER+frer_lane]),
            .init_done(lane_init_done[WTS_LANE_FRER+frer_lane])
        );
      end else if (frer_lane == WTS_FRER_LOST) begin : g_lost
        wts_csr_counter #(
            .DEPTH    (WTS_STAT_FRER_INDICES),
            .INC_W    (WTS_FRERS_LOST_W),
            .STORE    (WTS_CNT_STORE_FIFO),
            .ENTRIES  (WTS_CNT_FIFO_DEEP),
            .READ_PORT(WTS_CNT_READ_COPY)
        ) u_frer (
            .clk(clk),
            .rst_n(rst_n),
            .event_valid(frer_hit[frer_lane]),
            .event_addr(frer_index),
            .event_inc(frer_lost),
            .read_valid(lane_read_valid[WTS_LANE_FRER+frer_lane]),
            .read_addr(lane_read_addr[0+:FRER_INDEX_W]),
            .read_ack(lane_read_ack[WTS_LANE_FRER+frer_lane]),
            .read_data(lane_read_data[WTS_LANE_FRER+frer_lane]),
            .init_done(lane_init_done[WTS_LANE_FRER+frer_lane])
        );
      end else begin : g_recovery
        wts_csr_counter #(
            .DEPTH    (WTS_STAT_FRER_INDICES),
            .INC_W    (1),
            .STORE    (WTS_CNT_STORE_FIFO),
            .ENTRIES  (WTS_CNT_FIFO_DEEP),
            .READ_PORT(WTS_CNT_READ_COPY)
        ) u_frer (
            .clk(clk),
            .rst_n(rst_n),
            .event_valid(frer_hit[frer_lane]),
            .event_addr(frer_index),
            .event_inc(1'b1),
            .read_valid(lane_read_valid[WTS_LANE_FRER+frer_lane]),
            .read_addr(lane_read_addr[0+:FRER_INDEX_W]),
            .read_ack(lane_read_ack[WTS_LANE_FRER+frer_lane]),
            .read_data(lane_read_data[WTS_LANE_FRER+frer_lane]),
            .init_done(lane_init_done[WTS_LANE_FRER+frer_lane])
        );
      end
    end
  endgenerate

  // Transmission overruns per egress port and class
  wts_csr_counter #(
      .DEPTH(OVERRUN_DEPTH),
      .INC_W(1)
  ) u_tx_overrun (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(overrun_valid_q),
      .event_addr(overrun_addr),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_TX_OVERRUN]),
      .read_addr(lane_read_addr[0+:OVERRUN_ADDR_W]),
      .read_ack(lane_read_ack[WTS_LANE_TX_OVERRUN]),
      .read_data(lane_read_data[WTS_LANE_TX_OVERRUN]),
      .init_done(lane_init_done[WTS_LANE_TX_OVERRUN])
  );

  // Learning failures
  wts_csr_counter #(
      .DEPTH(1),
      .INC_W(1)
  ) u_learn_fail (
      .clk(clk),
      .rst_n(rst_n),
      .event_valid(learn_fail_q),
      .event_addr(1'b0),
      .event_inc(1'b1),
      .read_valid(lane_read_valid[WTS_LANE_LEARN]),
      .read_addr(1'b0),
      .read_ack(lane_read_ack[WTS_LANE_LEARN]),
      .read_data(lane_read_data[WTS_LANE_LEARN]),
      .init_done(lane_init_done[WTS_LANE_LEARN])
  );

  reg init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &lane_init_done;
    end
  end

  assign stat_init_done = init_done_q;

  // Decode the access address
  wire in_port_window = (access_addr[19:17] == WTS_WIN_STAT_PORT[19:17]);
  wire in_filter_window = (access_addr[19:16] == WTS_WIN_STAT_FILTER[19:16]);
  wire in_frer_window = (access_addr[19:16] == WTS_WIN_STAT_FRER[19:16]);
  wire in_learn = (access_addr[19:12] == WTS_WIN_GLOBAL[19:12]) &&
      (access_addr[11:3] == WTS_REG_LEARN_FAIL_LO[11:3]);
  wire [6:0] stat_port = access_addr[16:10];
  wire [SLOT_W-1:0] port_slot = access_addr[9:3];
  wire [SLOT_W-1:0] drop_reason = port_slot - DROP_SLOT;
  wire [SLOT_W-1:0] queue_tc = port_slot - QUEUE_SLOT;
  wire [SLOT_W-1:0] overrun_tc = port_slot - OVERRUN_SLOT;
  wire [PORT_IDX_W-1:0] decode_port = stat_port[0+:PORT_IDX_W];
  wire [2:0] filter_slot = access_addr[5:3];
  wire [3:0] frer_kind = access_addr[6:3];

  reg decode_mapped;
  reg [WTS_LANE_ID_W-1:0] decode_lane;
  reg [WTS_CNT_ADDR_W-1:0] decode_lane_addr;
  reg [WTS_SNAP_ID_W-1:0] decode_window;

  always @(*) begin
    decode_mapped = 1'b0;
    decode_lane = WTS_LANE_LEARN[WTS_LANE_ID_W-1:0];
    decode_lane_addr = {WTS_CNT_ADDR_W{1'b0}};
    decode_window = WTS_SNAP_GLOBAL[WTS_SNAP_ID_W-1:0];
    if (in_learn) begin
      decode_mapped = 1'b1;
    end else if (in_port_window) begin
      decode_window = WTS_SNAP_PORT[WTS_SNAP_ID_W-1:0];
      decode_lane_addr = {{(WTS_CNT_ADDR_W - PORT_IDX_W) {1'b0}}, stat_port[0+:PORT_IDX_W]};
      decode_mapped = (stat_port < PORT_LIMIT);
      if (port_slot == WTS_STAT_RX_FRAMES[9:3]) begin
        decode_lane = WTS_LANE_RX_FRAMES[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_RX_OCTETS[9:3]) begin
        decode_lane = WTS_LANE_RX_OCTETS[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_RX_FCS_ERRORS[9:3]) begin
        decode_lane = WTS_LANE_RX_FCS[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_RX_RUNTS[9:3]) begin
        decode_lane = WTS_LANE_RX_RUNTS[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_RX_OVERSIZE[9:3]) begin
        decode_lane = WTS_LANE_RX_OVERSIZE[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_RX_MAC_ERRORS[9:3]) begin
        decode_lane = WTS_LANE_RX_MACERR[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_RX_OVERFLOW[9:3]) begin
        decode_lane = WTS_LANE_RX_OVERFLOW[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_TX_FRAMES[9:3]) begin
        decode_lane = WTS_LANE_TX_FRAMES[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_TX_OCTETS[9:3]) begin
        decode_lane = WTS_LANE_TX_OCTETS[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_TX_ERRORS[9:3]) begin
        decode_lane = WTS_LANE_TX_ERRORS[WTS_LANE_ID_W-1:0];
      end else if (port_slot == WTS_STAT_TX_DISCARDS[9:3]) begin
        decode_lane = WTS_LANE_TX_DISCARDS[WTS_LANE_ID_W-1:0];
      end else if (drop_reason == {2'b00, WTS_DROP_PORT_DOWN}) begin
        decode_lane = WTS_LANE_PORT_DOWN[WTS_LANE_ID_W-1:0];
      end else if (drop_reason < NUM_REASON_SLOTS) begin
        decode_lane = WTS_LANE_DROP[WTS_LANE_ID_W-1:0];
        decode_lane_addr = {
          {(WTS_CNT_ADDR_W - DROP_ADDR_W) {1'b0}}, decode_port, drop_reason[0+:WTS_REASON_W]
        };
      end else if (queue_tc < NUM_TC_SLOTS) begin
        decode_lane = WTS_LANE_QUEUE_DROP[WTS_LANE_ID_W-1:0];
        decode_lane_addr = {
          {(WTS_CNT_ADDR_W - QUEUE_ADDR_W) {1'b0}}, decode_port, queue_tc[0+:WTS_TC_W]
        };
      end else if (overrun_tc < NUM_TC_SLOTS) begin
        decode_lane = WTS_LANE_TX_OVERRUN[WTS_LANE_ID_W-1:0];
        decode_lane_addr = {
          {(WTS_CNT_ADDR_W - QUEUE_ADDR_W) {1'b0}}, decode_port, overrun_tc[0+:WTS_TC_W]
        };
      end else begin
        decode_mapped = 1'b0;
      end
    end else if (in_filter_window) begin
      decode_window = WTS_SNAP_FILTER[WTS_SNAP_ID_W-1:0];
      decode_lane = WTS_LANE_MATCHING[WTS_LANE_ID_W-1:0] + {2'b00, filter_slot};
      decode_lane_addr = {{(WTS_CNT_ADDR_W - FILTER_ADDR_W) {1'b0}}, access_addr[6+:FILTER_ADDR_W]};
      decode_mapped = (filter_slot < FILTER_SLOT_LIMIT);
    end else if (in_frer_window) begin
      decode_window = WTS_SNAP_FRER[WTS_SNAP_ID_W-1:0];
      if (access_addr[15]) begin
        decode_lane = WTS_LANE_FRER[WTS_LANE_ID_W-1:0];
        decode_lane_addr = {
          {(WTS_CNT_ADDR_W - WTS_FRERS_HANDLE_W) {1'b0}}, access_addr[3+:WTS_FRERS_HANDLE_W]
        };
        decode_mapped = (access_addr[14:13] == 2'b00);
      end else begin
        decode_lane = WTS_LANE_FRER[WTS_LANE_ID_W-1:0] + {1'b0, frer_kind};
        decode_lane_addr = {{(WTS_CNT_ADDR_W - FRER_INDEX_W) {1'b0}}, access_addr[14:7]};
        decode_mapped = (frer_kind != WTS_FRER_GEN_FRAME) && (frer_kind < FRER_KIND_LIMIT);
      end
    end
  end

  reg read_wait;
  reg read_start;
  reg [WTS_LANE_ID_W-1:0] read_lane;
  reg [WTS_SNAP_ID_W-1:0] read_window;
  reg [WTS_CNT_HALF_W-1:0] snapshot[0:WTS_SNAP_WINDOWS-1];
  integer lane;
  integer window;

  // Answer writes, errors and high words at once, start low-word reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_done <= 1'b0;
      access_rdata <= {WTS_AXI_DATA_W{1'b0}};
      access_err <= 1'b0;
      read_wait <= 1'b0;
      read_start <= 1'b0;
      read_lane <= {WTS_LANE_ID_W{1'b0}};
      read_window <= {WTS_SNAP_ID_W{1'b0}};
      lane_read_addr <= {WTS_CNT_ADDR_W{1'b0}};
      for (lane = 0; lane < WTS_CNT_LANES; lane = lane + 1) begin
        lane_read_valid[lane] <= 1'b0;
      end
      for (window = 0; window < WTS_SNAP_WINDOWS; window = window + 1) begin
        snapshot[window] <= {WTS_CNT_HALF_W{1'b0}};
      end
    end else begin
      access_done <= 1'b0;
      for (lane = 0; lane < WTS_CNT_LANES; lane = lane + 1) begin
        lane_read_valid[lane] <= 1'b0;
      end

      if (access_valid) begin
        if (!decode_mapped || access_write) begin
          access_done  <= 1'b1;
          access_err   <= !decode_mapped;
          access_rdata <= {WTS_AXI_DATA_W{1'b0}};
        end else if (access_addr[2]) begin
          access_done  <= 1'b1;
          access_err   <= 1'b0;
          access_rdata <= snapshot[decode_window];
        end else begin
          read_start <= 1'b1;
          read_lane <= decode_lane;
          read_window <= decode_window;
          lane_read_addr <= decode_lane_addr;
        end
      end

      // Hold counter reads until every counter is cleared
      if (read_start && init_done_q) begin
        read_start <= 1'b0;
        read_wait <= 1'b1;
        lane_read_valid[read_lane] <= 1'b1;
      end

      if (read_wait && lane_read_ack[read_lane]) begin
        read_wait <= 1'b0;
        access_done <= 1'b1;
        access_err <= 1'b0;
        access_rdata <= lane_read_data[read_lane][0+:WTS_CNT_HALF_W];
        snapshot[read_window] <= lane_read_data[read_lane][WTS_CNT_HALF_W+:WTS_CNT_HALF_W];
      end
    end
  end

endmodule
