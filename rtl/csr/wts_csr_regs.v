// Global, port and class registers

module wts_csr_regs (
    clk,
    rst_n,
    access_valid,
    access_write,
    access_addr,
    access_wdata,
    access_wstrb,
    access_done,
    access_rdata,
    access_err,
    irq_event,
    irq,
    unit_init_done,
    stat_init_done,
    tx_port_quiesced,
    bm_port_flushed,
    pre_active,
    mac_verify_status,
    bm_free_count,
    bm_used_count,
    bm_inflight_count,
    csr_init_done,
    csr_port_rst_req,
    csr_port_rst,
    csr_port_rx_en,
    csr_port_tx_en,
    csr_port_ct_mode,
    csr_port_preempt_en,
    csr_port_one_step,
    csr_port_stag,
    csr_port_learn_en,
    csr_port_ingress_filter,
    csr_port_speed,
    csr_port_pvid,
    csr_port_default_pcp,
    csr_port_max_len,
    csr_port_pcp_map,
    csr_port_tx_latency,
    csr_port_rx_latency,
    csr_port_sched_tc,
    csr_port_cell_limit,
    csr_port_desc_limit,
    csr_port_preempt_class,
    csr_port_hold_advance,
    csr_port_release_advance,
    csr_class_max_sdu,
    csr_class_cell_limit,
    csr_class_desc_limit,
    csr_class_idle_slope,
    csr_rtag_etype,
    csr_learn_en,
    csr_aging_en,
    csr_aging_time,
    csr_sched_cell_reserve,
    csr_sched_desc_reserve
);

  parameter integer NUM_PORTS = 12;
  parameter integer NUM_CELLS = 8192;
  parameter integer FAST_PORT_BASE = 8;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_csr.vh"

  localparam integer NUM_CLASSES = NUM_PORTS * WTS_NUM_TC;
  localparam integer PORT_IDX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer CLASS_IDX_W = $clog2(NUM_CLASSES);
  localparam integer LIMIT_W = 14;
  localparam integer MAP_W = 24;
  localparam integer ADVANCE_W = 16;
  localparam integer CTRL_FLAGS_W = 8;
  localparam integer UNIT_INITS = 7;
  localparam [LIMIT_W-1:0] CELLS_RESET = NUM_CELLS[LIMIT_W-1:0];
  localparam [LIMIT_W-1:0] RESERVE_RESET = CELLS_RESET / 8;
  localparam [31:0] MAX_LEN_CEILING = WTS_MAX_FRAME_LIMIT;
  localparam [31:0] MAX_LEN_FLOOR = WTS_MIN_FRAME;
  localparam [CTRL_FLAGS_W-1:0] CTRL_FLAGS_RESET = (8'd1 << WTS_PORT_CTRL_RX_EN) |
      (8'd1 << WTS_PORT_CTRL_TX_EN) | (8'd1 << WTS_PORT_CTRL_LEARN_EN) |
      (8'd1 << WTS_PORT_CTRL_INGRESS_FILTER);
  localparam [6:0] PORT_LIMIT = NUM_PORTS[6:0];
  localparam [3:0] TC_LIMIT = WTS_NUM_TC[3:0];
  localparam [31:0] CAPABILITY_VALUE = (NUM_PORTS << WTS_CAP_PORTS_LSB) |
      (FAST_PORT_BASE << WTS_CAP_FAST_BASE_LSB) | (NUM_CELLS << WTS_CAP_CELLS_LSB);

  input wire clk;
  input wire rst_n;
  input wire access_valid;
  input wire access_write;
  input wire [WTS_AXI_ADDR_W-1:0] access_addr;
  input wire [WTS_AXI_DATA_W-1:0] access_wdata;
  input wire [4-1:0] access_wstrb;
  output reg access_done;
  output reg [WTS_AXI_DATA_W-1:0] access_rdata;
  output reg access_err;
  input wire [WTS_NUM_IRQ-1:0] irq_event;
  output wire irq;
  input wire [UNIT_INITS-1:0] unit_init_done;
  input wire stat_init_done;
  input wire [NUM_PORTS-1:0] tx_port_quiesced;
  input wire [NUM_PORTS-1:0] bm_port_flushed;
  input wire [NUM_PORTS-1:0] pre_active;
  input wire [NUM_PORTS * WTS_VERIFY_W-1:0] mac_verify_status;
  input wire [14-1:0] bm_free_count;
  input wire [14-1:0] bm_used_count;
  input wire [14-1:0] bm_inflight_count;
  output wire csr_init_done;
  output wire [NUM_PORTS-1:0] csr_port_rst_req;
  output wire [NUM_PORTS-1:0] csr_port_rst;
  output wire [NUM_PORTS-1:0] csr_port_rx_en;
  output wire [NUM_PORTS-1:0] csr_port_tx_en;
  output wire [NUM_PORTS-1:0] csr_port_ct_mode;
  output wire [NUM_PORTS-1:0] csr_port_preempt_en;
  output wire [NUM_PORTS-1:0] csr_port_one_step;
  output wire [NUM_PORTS-1:0] csr_port_stag;
  output wire [NUM_PORTS-1:0] csr_port_learn_en;
  output wire [NUM_PORTS-1:0] csr_port_ingress_filter;
  output wire [NUM_PORTS * WTS_SPEED_W-1:0] csr_port_speed;
  output wire [NUM_PORTS * WTS_VID_W-1:0] csr_port_pvid;
  output wire [NUM_PORTS * WTS_PCP_W-1:0] csr_port_default_pcp;
  output wire [NUM_PORTS * WTS_LEN_W-1:0] csr_port_max_len;
  output wire [NUM_PORTS * MAP_W-1:0] csr_port_pcp_map;
  output wire [NUM_PORTS * 32-1:0] csr_port_tx_latency;
  output wire [NUM_PORTS * 32-1:0] csr_port_rx_latency;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_sched_tc;
  output wire [NUM_PORTS * LIMIT_W-1:0] csr_port_cell_limit;
  output wire [NUM_PORTS * LIMIT_W-1:0] csr_port_desc_limit;
  output wire [NUM_PORTS * WTS_NUM_TC-1:0] csr_port_preempt_class;
  output wire [NUM_PORTS * ADVANCE_W-1:0] csr_port_hold_advance;
  output wire [NUM_PORTS * ADVANCE_W-1:0] csr_port_release_advance;
  output wire [NUM_CLASSES * WTS_LEN_W-1:0] csr_class_max_sdu;
  output wire [NUM_CLASSES * LIMIT_W-1:0] csr_class_cell_limit;
  output wire [NUM_CLASSES * LIMIT_W-1:0] csr_class_desc_limit;
  output wire [NUM_CLASSES * 32-1:0] csr_class_idle_slope;
  output wire [WTS_ETYPE_W-1:0] csr_rtag_etype;
  output wire csr_learn_en;
  output wire csr_aging_en;
  output wire [32-1:0] csr_aging_time;
  output wire [LIMIT_W-1:0] csr_sched_cell_reserve;
  output wire [LIMIT_W-1:0] csr_sched_desc_reserve;

  // Byte-lane merge of a write into the old value
  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    reg [31:0] mask;
    begin
      mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      merge_bytes = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Global storage
  reg ctrl_learn_en;
  reg ctrl_aging_en;
  reg [31:0] aging_time;
  reg [WTS_ETYPE_W-1:0] rtag_etype;
  reg [LIMIT_W-1:0] sched_cell_reserve;
  reg [LIMIT_W-1:0] sched_desc_reserve;
  reg [NUM_PORTS-1:0] port_reset;
  reg [NUM_PORTS-1:0] port_in_reset;
  reg [WTS_NUM_IRQ-1:0] irq_status;
  reg [WTS_NUM_IRQ-1:0] irq_enable;
  reg [31:0] scratch;
  reg irq_q;
  reg init_done_q;

  // Port storage
  reg [CTRL_FLAGS_W-1:0] port_flags[0:NUM_PORTS-1];
  reg [WTS_SPEED_W-1:0] port_speed[0:NUM_PORTS-1];
  reg [WTS_VID_W-1:0] port_pvid[0:NUM_PORTS-1];
  reg [WTS_PCP_W-1:0] port_pcp[0:NUM_PORTS-1];
  reg [WTS_LEN_W-1:0] port_max_len[0:NUM_PORTS-1];
  reg [MAP_W-1:0] port_pcp_map[0:NUM_PORTS-1];
  reg [31:0] port_tx_latency[0:NUM_PORTS-1];
  reg [31:0] port_rx_latency[0:NUM_PORTS-1];
  reg [WTS_NUM_TC-1:0] port_sched_tc[0:NUM_PORTS-1];
  reg [LIMIT_W-1:0] port_cell_limit[0:NUM_PORTS-1];
  reg [LIMIT_W-1:0] port_desc_limit[0:NUM_PORTS-1];
  reg [WTS_NUM_TC-1:0] port_preempt[0:NUM_PORTS-1];
  reg [ADVANCE_W-1:0] port_hold_advance[0:NUM_PORTS-1];
  reg [ADVANCE_W-1:0] port_release_advance[0:NUM_PORTS-1];

  // Class storage, port * 8 + class
  reg [WTS_LEN_W-1:0] class_max_sdu[0:NUM_CLASSES-1];
  reg [LIMIT_W-1:0] class_cell_limit[0:NUM_CLASSES-1];
  reg [LIMIT_W-1:0] class_desc_limit[0:NUM_CLASSES-1];
  reg [31:0] class_idle_slope[0:NUM_CLASSES-1];

  // Decode stage
  wire in_global = (access_addr[19:12] == WTS_WIN_GLOBAL[19:12]);
  wire in_port = (access_addr[19:14] == WTS_WIN_PORT[19:14]);
  wire in_class = (access_addr[19:14] == WTS_WIN_CLASS[19:14]);
  wire [5:0] addr_port = access_addr[13:8];
  wire [3:0] addr_tc = access_addr[7:4];

  reg global_s1;
  reg port_s1;
  reg class_s1;
  reg write_s1;
  reg [11:0] offset_s1;
  reg [PORT_IDX_W-1:0] port_s1_index;
  reg [CLASS_IDX_W-1:0] class_s1_index;
  reg [31:0] wdata_s1;
  reg [3:0] wstrb_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_s1 <= 1'b0;
      port_s1   <= 1'b0;
      class_s1  <= 1'b0;
    end else begin
      global_s1 <= access_valid && in_global;
      port_s1 <= access_valid && in_port && ({1'b0, addr_port} < PORT_LIMIT);
      class_s1 <= access_valid && in_class && ({1'b0, addr_port} < PORT_LIMIT) && (addr_tc < TC_LIMIT);
    end
  end

  reg access_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_s1 <= 1'b0;
    end else begin
      access_s1 <= access_valid;
    end
  end

  always @(posedge clk) begin
    if (access_valid) begin
      write_s1 <= access_write;
      offset_s1 <= access_addr[11:0];
      port_s1_index <= addr_port[0+:PORT_IDX_W];
      class_s1_index <= {addr_port[0+:PORT_IDX_W], addr_tc[0+:WTS_TC_W]};
      wdata_s1 <= access_wdata;
      wstrb_s1 <= access_wstrb;
    end
  end

  // Read values of the addressed port and class
  wire [31:0] status_value = {23'd0, stat_init_done, unit_init_done, init_done_q};
  wire [31:0] port_ctrl_value = {22'd0, port_speed[port_s1_index], port_flags[port_s1_index]};
  wire [31:0] port_vlan_value = {16'd0, port_pcp[port_s1_index], 1'b0, port_pvid[port_s1_index]};
  wire [31:0] port_status_value = {
    28'd0,
    mac_verify_status[port_s1_index*WTS_VERIFY_W+:WTS_VERIFY_W],
    pre_active[port_s1_index],
    port_in_reset[port_s1_index]
  };

  reg global_hit;
  reg [31:0] global_value;
  reg port_hit;
  reg [31:0] port_value;
  reg class_hit;
  reg [31:0] class_value;

  always @(*) begin
    global_hit   = 1'b1;
    global_value = 32'd0;
    case (offset_s1)
      WTS_REG_ID: global_value = WTS_ID_VALUE;
      WTS_REG_VERSION: global_value = WTS_VERSION_VALUE;
      WTS_REG_CAPABILITY: global_value = CAPABILITY_VALUE;
      WTS_REG_STATUS: global_value = status_value;
      WTS_REG_CTRL: begin
        global_value[WTS_CTRL_LEARN_EN] = ctrl_learn_en;
        global_value[WTS_CTRL_AGING_EN] = ctrl_aging_en;
      end
      WTS_REG_AGING_TIME: global_value = aging_time;
      WTS_REG_RTAG_ETYPE: global_value[0+:WTS_ETYPE_W] = rtag_etype;
      WTS_REG_SCHED_CELL_RESERVE: global_value[0+:LIMIT_W] = sched_cell_reserve;
      WTS_REG_SCHED_DESC_RESERVE: global_value[0+:LIMIT_W] = sched_desc_reserve;
      WTS_REG_PORT_RESET: global_value[0+:NUM_PORTS] = port_reset;
      WTS_REG_PORT_RESET_STATUS: global_value[0+:NUM_PORTS] = port_in_reset;
      WTS_REG_IRQ_STATUS: global_value[0+:WTS_NUM_IRQ] = irq_status;
      WTS_REG_IRQ_ENABLE: global_value[0+:WTS_NUM_IRQ] = irq_enable;
      WTS_REG_BUF_FREE: global_value[0+:14] = bm_free_count;
      WTS_REG_BUF_USED: global_value[0+:14] = bm_used_count;
      WTS_REG_BUF_INFLIGHT: global_value[0+:14] = bm_inflight_count;
      WTS_REG_SCRATCH: global_value = scratch;
      default: global_hit = 1'b0;
    endcase
  end

  always @(*) begin
    port_hit   = 1'b1;
    port_value = 32'd0;
    case (offset_s1[7:0])
      WTS_REG_PORT_CTRL: port_value = port_ctrl_value;
      WTS_REG_PORT_VLAN: port_value = port_vlan_value;
      WTS_REG_PORT_MAX_LEN: port_value[0+:WTS_LEN_W] = port_max_len[port_s1_index];
      WTS_REG_PORT_PCP_MAP: port_value[0+:MAP_W] = port_pcp_map[port_s1_index];
      WTS_REG_PORT_TX_LATENCY: port_value = port_tx_latency[port_s1_index];
      WTS_REG_PORT_RX_LATENCY: port_value = port_rx_latency[port_s1_index];
      WTS_REG_PORT_SCHED_TC: port_value[0+:WTS_NUM_TC] = port_sched_tc[port_s1_index];
      WTS_REG_PORT_CELL_LIMIT: port_value[0+:LIMIT_W] = port_cell_limit[port_s1_index];
      WTS_REG_PORT_DESC_LIMIT: port_value[0+:LIMIT_W] = port_desc_limit[port_s1_index];
      WTS_REG_PORT_PREEMPT: port_value[0+:WTS_NUM_TC] = port_preempt[port_s1_index];
      WTS_REG_PORT_HOLD_ADVANCE: port_value[0+:ADVANCE_W] = port_hold_advance[port_s1_index];
      WTS_REG_PORT_RELEASE_ADVANCE: port_value[0+:ADVANCE_W] = port_release_advance[port_s1_index];
      WTS_REG_PORT_STATUS: port_value = port_status_value;
      default: port_hit = 1'b0;
    endcase
  end

  always @(*) begin
    class_hit   = 1'b1;
    class_value = 32'd0;
    case (offset_s1[3:0])
      WTS_REG_CLASS_MAX_SDU: class_value[0+:WTS_LEN_W] = class_max_sdu[class_s1_index];
      WTS_REG_CLASS_CELL_LIMIT: class_value[0+:LIMIT_W] = class_cell_limit[class_s1_index];
      WTS_REG_CLASS_DESC_LIMIT: class_value[0+:LIMIT_W] = class_desc_limit[class_s1_index];
      WTS_REG_CLASS_IDLE_SLOPE: class_value = class_idle_slope[class_s1_index];
      default: class_hit = 1'b0;
    endcase
  end

  // Answer the access
  wire hit_s1 = (global_s1 && global_hit) || (port_s1 && port_hit) || (class_s1 && class_hit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_done  <= 1'b0;
      access_err   <= 1'b0;
      access_rdata <= {WTS_AXI_DATA_W{1'b0}};
    end else begin
      access_done <= access_s1;
      if (access_s1) begin
        access_err <= !hit_s1;
        access_rdata <= (!hit_s1 || write_s1) ? 32'd0
            : global_s1 ? global_value : port_s1 ? port_value : class_value;
      end
    end
  end

  // Write values, merged by byte lane
  wire global_write = global_s1 && global_hit && write_s1;
  wire port_write = port_s1 && port_hit && write_s1;
  wire class_write = class_s1 && class_hit && write_s1;
  wire [31:0] global_merged = merge_bytes(global_value, wdata_s1, wstrb_s1);
  wire [31:0] port_merged = merge_bytes(port_value, wdata_s1, wstrb_s1);
  wire [31:0] class_merged = merge_bytes(class_value, wdata_s1, wstrb_s1);
  // Only the interrupt bits of the strobe mask are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] strobe_mask = {
    {8{wstrb_s1[3]}}, {8{wstrb_s1[2]}}, {8{wstrb_s1[1]}}, {8{wstrb_s1[0]}}
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WTS_NUM_IRQ-1:0] irq_clear = (global_write && (offset_s1 == WTS_REG_IRQ_STATUS))
      ? (wdata_s1[0+:WTS_NUM_IRQ] & strobe_mask[0+:WTS_NUM_IRQ]) : {WTS_NUM_IRQ{1'b0}};

  // Clamp the speed code to what the port supports
  wire port_fast = ({{(32 - PORT_IDX_W) {1'b0}}, port_s1_index} >= FAST_PORT_BASE);
  wire [WTS_SPEED_W-1:0] speed_written = port_merged[WTS_PORT_CTRL_SPEED_LSB+:WTS_SPEED_W];
  wire [WTS_SPEED_W-1:0] speed_clamped = port_fast
      ? ((speed_written == WTS_SPEED_1G) ? WTS_SPEED_2G5 : speed_written)
      : {1'b0, speed_written[0]};

  // Saturate the maximum frame length
  wire [WTS_LEN_W-1:0] max_len_clamped = (port_merged > MAX_LEN_CEILING) ? MAX_LEN_CEILING[0+:WTS_LEN_W]
      : (port_merged < MAX_LEN_FLOOR) ? MAX_LEN_FLOOR[0+:WTS_LEN_W] : port_merged[0+:WTS_LEN_W];

  // Global registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_learn_en <= 1'b1;
      ctrl_aging_en <= 1'b1;
      aging_time <= WTS_AGING_TIME_DEFAULT;
      rtag_etype <= WTS_RTAG_ETYPE_DEFAULT;
      sched_cell_reserve <= RESERVE_RESET;
      sched_desc_reserve <= RESERVE_RESET;
      port_reset <= {NUM_PORTS{1'b0}};
      irq_enable <= {WTS_NUM_IRQ{1'b0}};
      scratch <= 32'd0;
    end else if (global_write) begin
      case (offset_s1)
        WTS_REG_CTRL: begin
          ctrl_learn_en <= global_merged[WTS_CTRL_LEARN_EN];
          ctrl_aging_en <= global_merged[WTS_CTRL_AGING_EN];
        end
        WTS_REG_AGING_TIME: aging_time <= global_merged;
        WTS_REG_RTAG_ETYPE: rtag_etype <= global_merged[0+:WTS_ETYPE_W];
        WTS_REG_SCHED_CELL_RESERVE: sched_cell_reserve <= global_merged[0+:LIMIT_W];
        WTS_REG_SCHED_DESC_RESERVE: sched_desc_reserve <= global_merged[0+:LIMIT_W];
        WTS_REG_PORT_RESET: port_reset <= global_merged[0+:NUM_PORTS];
        WTS_REG_IRQ_ENABLE: irq_enable <= global_merged[0+:WTS_NUM_IRQ];
        WTS_REG_SCRATCH: scratch <= global_merged;
        default: ;
      endcase
    end
  end

  // Port registers
  integer port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        port_flags[port] <= CTRL_FLAGS_RESET;
        port_speed[port] <= (port >= FAST_PORT_BASE) ? WTS_SPEED_10G : WTS_SPEED_2G5;
        port_pvid[port] <= WTS_PVID_DEFAULT;
        port_pcp[port] <= {WTS_PCP_W{1'b0}};
        port_max_len[port] <= WTS_DEFAULT_MAX_FRAME[0+:WTS_LEN_W];
        port_pcp_map[port] <= WTS_PCP_MAP_DEFAULT;
        port_tx_latency[port] <= 32'd0;
        port_rx_latency[port] <= 32'd0;
        port_sched_tc[port] <= {WTS_NUM_TC{1'b0}};
        port_cell_limit[port] <= CELLS_RESET;
        port_desc_limit[port] <= CELLS_RESET;
        port_preempt[port] <= {WTS_NUM_TC{1'b0}};
        port_hold_advance[port] <= {ADVANCE_W{1'b0}};
        port_release_advance[port] <= {ADVANCE_W{1'b0}};
      end
    end else if (port_write) begin
      case (offset_s1[7:0])
        WTS_REG_PORT_CTRL: begin
          port_flags[port_s1_index] <= port_merged[0+:CTRL_FLAGS_W];
          port_speed[port_s1_index] <= speed_clamped;
        end
        WTS_REG_PORT_VLAN: begin
          port_pvid[port_s1_index] <= port_merged[WTS_PORT_VLAN_PVID_LSB+:WTS_VID_W];
          port_pcp[port_s1_index]  <= port_merged[WTS_PORT_VLAN_PCP_LSB+:WTS_PCP_W];
        end
        WTS_REG_PORT_MAX_LEN: port_max_len[port_s1_index] <= max_len_clamped;
        WTS_REG_PORT_PCP_MAP: port_pcp_map[port_s1_index] <= port_merged[0+:MAP_W];
        WTS_REG_PORT_TX_LATENCY: port_tx_latency[port_s1_index] <= port_merged;
        WTS_REG_PORT_RX_LATENCY: port_rx_latency[port_s1_index] <= port_merged;
        WTS_REG_PORT_SCHED_TC: port_sched_tc[port_s1_index] <= port_merged[0+:WTS_NUM_TC];
        WTS_REG_PORT_CELL_LIMIT: port_cell_limit[port_s1_index] <= port_merged[0+:LIMIT_W];
        WTS_REG_PORT_DESC_LIMIT: port_desc_limit[port_s1_index] <= port_merged[0+:LIMIT_W];
        WTS_REG_PORT_PREEMPT: port_preempt[port_s1_index] <= port_merged[0+:WTS_NUM_TC];
        WTS_REG_PORT_HOLD_ADVANCE: port_hold_advance[port_s1_index] <= port_merged[0+:ADVANCE_W];
        WTS_REG_PORT_RELEASE_ADVANCE:
        port_release_advance[port_s1_index] <= port_merged[0+:ADVANCE_W];
        default: ;
      endcase
    end
  end

  // Class registers
  integer class_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin
        class_max_sdu[class_index] <= {WTS_LEN_W{1'b0}};
        class_cell_limit[class_index] <= CELLS_RESET;
        class_desc_limit[class_index] <= CELLS_RESET;
        class_idle_slope[class_index] <= 32'd0;
      end
    end else if (class_write) begin
      case (offset_s1[3:0])
        WTS_REG_CLASS_MAX_SDU: class_max_sdu[class_s1_index] <= class_merged[0+:WTS_LEN_W];
        WTS_REG_CLASS_CELL_LIMIT: class_cell_limit[class_s1_index] <= class_merged[0+:LIMIT_W];
        WTS_REG_CLASS_DESC_LIMIT: class_desc_limit[class_s1_index] <= class_merged[0+:LIMIT_W];
        WTS_REG_CLASS_IDLE_SLOPE: class_idle_slope[class_s1_index] <= class_merged;
        default: ;
      endcase
    end
  end

  // Sequence per-port resets
  wire [NUM_PORTS-1:0] port_enter = port_reset & tx_port_quiesced & ~port_in_reset;
  wire [NUM_PORTS-1:0] port_leave = ~port_reset & bm_port_flushed & port_in_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_in_reset <= {NUM_PORTS{1'b0}};
    end else begin
      port_in_reset <= (port_in_reset | port_enter) & ~port_leave;
    end
  end

  // Latch interrupts, a set beats a clear in the same cycle
  wire [WTS_NUM_IRQ-1:0] irq_set = irq_event |
      ({{(WTS_NUM_IRQ - 1) {1'b0}}, |port_leave} << WTS_IRQ_PORT_RESET_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {WTS_NUM_IRQ{1'b0}};
      irq_q <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_q <= |(irq_status & irq_enable);
    end
  end

  // Combine the init sweeps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= (&unit_init_done) && stat_init_done;
    end
  end

  // Drive the configuration outputs
  genvar p;
  genvar c;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      assign csr_port_rx_en[p] = port_flags[p][WTS_PORT_CTRL_RX_EN];
      assign csr_port_tx_en[p] = port_flags[p][WTS_PORT_CTRL_TX_EN];
      assign csr_port_ct_mode[p] = port_flags[p][WTS_PORT_CTRL_CUT_THROUGH];
      assign csr_port_preempt_en[p] = port_flags[p][WTS_PORT_CTRL_PREEMPT_EN];
      assign csr_port_one_step[p] = port_flags[p][WTS_PORT_CTRL_ONE_STEP];
      assign csr_port_stag[p] = port_flags[p][WTS_PORT_CTRL_STAG];
      assign csr_port_learn_en[p] = port_flags[p][WTS_PORT_CTRL_LEARN_EN];
      assign csr_port_ingress_filter[p] = port_flags[p][WTS_PORT_CTRL_INGRESS_FILTER];
      assign csr_port_speed[p*WTS_SPEED_W+:WTS_SPEED_W] = port_speed[p];
      assign csr_port_pvid[p*WTS_VID_W+:WTS_VID_W] = port_pvid[p];
      assign csr_port_default_pcp[p*WTS_PCP_W+:WTS_PCP_W] = port_pcp[p];
      assign csr_port_max_len[p*WTS_LEN_W+:WTS_LEN_W] = port_max_len[p];
      assign csr_port_pcp_map[p*MAP_W+:MAP_W] = port_pcp_map[p];
      assign csr_port_tx_latency[p*32+:32] = port_tx_latency[p];
      assign csr_port_rx_latency[p*32+:32] = port_rx_latency[p];
      assign csr_port_sched_tc[p*WTS_NUM_TC+:WTS_NUM_TC] = port_sched_tc[p];
      assign csr_port_cell_limit[p*LIMIT_W+:LIMIT_W] = port_cell_limit[p];
      assign csr_port_desc_limit[p*LIMIT_W+:LIMIT_W] = port_desc_limit[p];
      assign csr_port_preempt_class[p*WTS_NUM_TC+:WTS_NUM_TC] = port_preempt[p];
      assign csr_port_hold_advance[p*ADVANCE_W+:ADVANCE_W] = port_hold_advance[p];
      assign csr_port_release_advance[p*ADVANCE_W+:ADVANCE_W] = port_release_advance[p];
    end

    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_class
      assign csr_class_max_sdu[c*WTS_LEN_W+:WTS_LEN_W] = class_max_sdu[c];
      assign csr_class_cell_limit[c*LIMIT_W+:LIMIT_W] = class_cell_limit[c];
      assign csr_class_desc_limit[c*LIMIT_W+:LIMIT_W] = class_desc_limit[c];
      assign csr_class_idle_slope[c*32+:32] = class_idle_slope[c];
    end
  endgenerate

  assign csr_port_rst_req = port_reset;
  assign csr_port_rst = port_in_reset;
  assign csr_rtag_etype = rtag_etype;
  assign csr_learn_en = ctrl_learn_en;
  assign csr_aging_en = ctrl_aging_en;
  assign csr_aging_time = aging_time;
  assign csr_sched_cell_reserve = sched_cell_reserve;
  assign csr_sched_desc_reserve = sched_desc_reserve;
  assign irq = irq_q;
  assign csr_init_done = init_done_q;

endmodule
