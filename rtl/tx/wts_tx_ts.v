// Two-step timestamp FIFO

module wts_tx_ts (
    clk,
    rst_n,
    capture_valid,
    capture,
    capture_pop,
    stamp_req,
    stamp_ptr,
    stamp_record,
    stamp_cycle,
    ptp_time,
    ptp_addend,
    csr_reg_valid,
    csr_reg_write,
    csr_reg_addr,
    csr_reg_wdata,
    csr_reg_sel,
    tx_reg_ack,
    tx_reg_rdata,
    tx_reg_err,
    tx_irq_two_step
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_tx.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer STREAM_INDEX_W = $clog2(NUM_STREAMS);
  localparam integer PART_W = WTS_ADDEND_W + 4;
  localparam integer PRODUCT_W = WTS_ADDEND_W + WTS_SUBCYCLE_W;
  localparam integer DELAY = WTS_TX_STAMP_LATENCY;

  input wire clk;
  input wire rst_n;
  input wire [NUM_STREAMS-1:0] capture_valid;
  input wire [NUM_STREAMS*WTS_TXC_W-1:0] capture;
  output wire [NUM_STREAMS-1:0] capture_pop;
  output wire stamp_req;
  output wire [WTS_TX_REC_ENTRY_W-1:0] stamp_ptr;
  // Only the report fields of the record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TXR_W-1:0] stamp_record;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WTS_TX_STAMP_CYCLE_W-1:0] stamp_cycle;
  input wire [WTS_TIME_W-1:0] ptp_time;
  input wire [WTS_ADDEND_W-1:0] ptp_addend;
  input wire csr_reg_valid;
  input wire csr_reg_write;
  // The window is decoded by csr, so only the offset bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_AXI_ADDR_W-1:0] csr_reg_addr;
  input wire [WTS_AXI_DATA_W-1:0] csr_reg_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire csr_reg_sel;
  output wire tx_reg_ack;
  output wire [WTS_AXI_DATA_W-1:0] tx_reg_rdata;
  output wire tx_reg_err;
  output wire tx_irq_two_step;

  // Take one strobe capture per cycle, round robin
  wire [NUM_STREAMS-1:0] grant;
  wire [STREAM_INDEX_W-1:0] grant_index;

  wts_rr_arb #(
      .N(NUM_STREAMS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(capture_valid),
      .advance(1'b1),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign capture_pop = grant;

  // Register the granted capture
  reg [DELAY-1:0] stamp_valid;
  reg [WTS_STREAM_W-1:0] stamp_stream[0:DELAY-1];
  // The report comes from the record store one cycle after the grant
  reg [WTS_TXR_REPORT_W-1:0] stamp_report[1:DELAY-1];
  wire [WTS_TIME_W-1:0] stamp_time_s1;
  reg [WTS_TIME_W-1:0] stamp_time_s2;
  wire [WTS_ADDEND_W-1:0] stamp_addend_s1;
  reg [WTS_SUBCYCLE_W-1:0] stamp_offset_s1;
  reg [PART_W-1:0] stamp_part_lo_s2;
  reg [PART_W-1:0] stamp_part_hi_s2;
  wire [WTS_TXC_W-1:0] granted = capture[WTS_TXC_W*grant_index+:WTS_TXC_W];

  // Read the record of the granted capture from the record store
  assign stamp_req = (grant != {NUM_STREAMS{1'b0}});
  assign stamp_ptr = granted[WTS_TXC_RECORD_LSB+:WTS_TX_REC_ENTRY_W];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_valid <= {DELAY{1'b0}};
    end else begin
      stamp_valid <= {stamp_valid[DELAY-2:0], |grant};
    end
  end

  always @(posedge clk) begin
    stamp_stream[0] <= {{(WTS_STREAM_W - STREAM_INDEX_W) {1'b0}}, grant_index};
    stamp_stream[1] <= stamp_stream[0];
    stamp_report[1] <= stamp_record[WTS_TXR_REPORT_LSB+:WTS_TXR_REPORT_W];
    for (i = 2; i < DELAY; i = i + 1) begin
      stamp_stream[i] <= stamp_stream[i-1];
      stamp_report[i] <= stamp_report[i-1];
    end
    stamp_offset_s1 <= granted[WTS_TXC_OFFSET_LSB+:WTS_SUBCYCLE_W];
  end

  // Keep the time and addend of the last cycles, so that a capture holds only
  // the number of its strobe cycle. A capture waits for its grant at most
  // NUM_STREAMS cycles, less than the history holds.
  wts_ram_1r1w #(
      .WIDTH(WTS_ADDEND_W + WTS_TIME_W),
      .DEPTH(WTS_TX_STAMP_HISTORY)
  ) u_history (
      .clk(clk),
      .rd_en(|grant),
      .rd_addr(granted[WTS_TXC_CYCLE_LSB+:WTS_TX_STAMP_CYCLE_W]),
      .rd_data({stamp_addend_s1, stamp_time_s1}),
      .wr_en(1'b1),
      .wr_addr(stamp_cycle),
      .wr_data({ptp_addend, ptp_time})
  );

  // Multiply offset halves by the addend
  always @(posedge clk) begin
    stamp_part_lo_s2 <= stamp_offset_s1[3:0] * stamp_addend_s1;
    stamp_part_hi_s2 <= stamp_offset_s1[7:4] * stamp_addend_s1;
    stamp_time_s2 <= stamp_time_s1;
  end

  // Sum and truncate, then add to the strobe time
  // The low product bits fall away in the truncating shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product = {{(PRODUCT_W - PART_W) {1'b0}}, stamp_part_lo_s2}
      + {stamp_part_hi_s2, 4'b0000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WTS_RESID_W-1:0] amount = {{(WTS_RESID_W - PRODUCT_W + 8) {1'b0}}, product[PRODUCT_W-1:8]};
  wire [WTS_TIME_W-1:0] egress_time;

  wts_ptp_time_add u_time_add (
      .clk(clk),
      .time_in(stamp_time_s2),
      .amount(amount),
      .time_out(egress_time)
  );

  // Timestamp FIFO; a record that finds it full is dropped
  wire fifo_push = stamp_valid[DELAY-1];
  wire [WTS_TSF_W-1:0] fifo_push_data = {egress_time, stamp_stream[DELAY-1], stamp_report[DELAY-1]};
  wire fifo_full;
  wire fifo_empty;
  wire fifo_pop;
  wire [WTS_TSF_W-1:0] fifo_head;
  wire [WTS_TX_TS_COUNT_W-1:0] fifo_count;

  wts_fifo_ram #(
      .WIDTH(WTS_TSF_W),
      .DEPTH(WTS_TX_TS_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fifo_push && !fifo_full),
      .push_data(fifo_push_data),
      .full(fifo_full),
      .pop(fifo_pop),
      .pop_data(fifo_head),
      .empty(fifo_empty),
      .count(fifo_count)
  );

  // Decode the register access
  wire reg_access = csr_reg_valid && csr_reg_sel;
  wire [11:0] reg_offset = csr_reg_addr[11:0];
  wire reg_write = reg_access && csr_reg_write;
  wire reg_read = reg_access && !csr_reg_write;
  wire [WTS_TXR_REPORT_W-1:0] head_report = fifo_head[WTS_TSF_REPORT_LSB+:WTS_TXR_REPORT_W];
  wire [WTS_STREAM_W-1:0] head_stream = fifo_head[WTS_TSF_STREAM_LSB+:WTS_STREAM_W];
  wire [WTS_TIME_W-1:0] head_egress = fifo_head[WTS_TSF_EGRESS_LSB+:WTS_TIME_W];
  wire [WTS_FI_TS_W-1:0] head_ingress = head_report[WTS_TXR_TS_LSB+:WTS_FI_TS_W];
  reg overflow;

  reg reg_known;
  reg [WTS_AXI_DATA_W-1:0] reg_value;

  always @(*) begin
    reg_known = 1'b1;
    reg_value = {WTS_AXI_DATA_W{1'b0}};
    case (reg_offset)
      WTS_TX_REG_TS_STATUS: begin
        reg_value[WTS_TX_TS_COUNT_W-1:0]  = fifo_count;
        reg_value[WTS_TX_TS_OVERFLOW_BIT] = overflow;
      end
      WTS_TX_REG_TS_DATA0: begin
        reg_value[15:0]  = head_report[WTS_TXR_SEQ_LSB+:16];
        reg_value[23:16] = head_report[WTS_TXR_DOMAIN_LSB+:8];
        reg_value[27:24] = head_report[WTS_TXR_MSGTYPE_LSB+:4];
      end
      WTS_TX_REG_TS_DATA1: begin
        reg_value[WTS_STREAM_W-1:0] = head_stream;
        reg_value[31:16] = head_ingress[WTS_TIME_SEC_LSB+:16];
      end
      WTS_TX_REG_TS_DATA2: reg_value = head_ingress[WTS_TIME_NS_LSB+:WTS_TIME_NS_W];
      WTS_TX_REG_TS_DATA3: reg_value = head_ingress[WTS_TIME_FRAC_LSB+:WTS_TIME_FRAC_W];
      WTS_TX_REG_TS_DATA4: reg_value = head_egress[WTS_TIME_SEC_LSB+:32];
      WTS_TX_REG_TS_DATA5: reg_value[15:0] = head_egress[WTS_TIME_SEC_LSB+32+:16];
      WTS_TX_REG_TS_DATA6: reg_value = head_egress[WTS_TIME_NS_LSB+:WTS_TIME_NS_W];
      WTS_TX_REG_TS_DATA7: reg_value = head_egress[WTS_TIME_FRAC_LSB+:WTS_TIME_FRAC_W];
      default: reg_known = 1'b0;
    endcase
    if (fifo_empty && (reg_offset != WTS_TX_REG_TS_STATUS)) begin
      reg_value = {WTS_AXI_DATA_W{1'b0}};
    end
  end

  // Pop the entry when its last word is read
  assign fifo_pop = reg_read && (reg_offset == WTS_TX_REG_TS_DATA7) && !fifo_empty;

  // Answer one cycle after the request
  reg reg_ack;
  reg reg_err;
  reg [WTS_AXI_DATA_W-1:0] reg_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ack   <= 1'b0;
      reg_err   <= 1'b0;
      reg_rdata <= {WTS_AXI_DATA_W{1'b0}};
    end else begin
      reg_ack   <= reg_access;
      reg_err   <= reg_access && !reg_known;
      reg_rdata <= reg_read ? reg_value : {WTS_AXI_DATA_W{1'b0}};
    end
  end

  // Flag a dropped record until software clears it
  wire overflow_clear = reg_write && (reg_offset == WTS_TX_REG_TS_STATUS)
      && csr_reg_wdata[WTS_TX_TS_OVERFLOW_BIT];
  reg irq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow <= 1'b0;
      irq <= 1'b0;
    end else begin
      if (fifo_push && fifo_full) begin
        overflow <= 1'b1;
      end else if (overflow_clear) begin
        overflow <= 1'b0;
      end
      irq <= fifo_push && fifo_empty;
    end
  end

  assign tx_reg_ack = reg_ack;
  assign tx_reg_rdata = reg_rdata;
  assign tx_reg_err = reg_err;
  assign tx_irq_two_step = irq;

endmodule
