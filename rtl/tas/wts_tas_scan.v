// Open-class scan of a pending gate list

module wts_tas_scan (
    clk,
    rst_n,
    scan_start,
    scan_bank,
    scan_len,
    scan_cycle,
    ram_grant,
    ram_rd_data,
    ram_rd_req,
    ram_rd_addr,
    scan_done,
    scan_open,
    scan_window
);

  `include "wts_defs.vh"
  `include "wts_tas.vh"

  localparam integer INDEX_W = WTS_TAS_ENTRY_INDEX_W;
  localparam integer LEN_W = WTS_TAS_LIST_LEN_W;
  localparam integer WINDOW_W = WTS_TAS_WINDOW_W;
  localparam [WINDOW_W-1:0] WINDOW_MAX = {WINDOW_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire scan_start;
  // The bank and the length must hold from the cycle after scan_start to the
  // next start, and the cycle time is taken with the start
  input wire scan_bank;
  input wire [LEN_W-1:0] scan_len;
  input wire [WTS_TAS_INTERVAL_W-1:0] scan_cycle;
  input wire ram_grant;
  // Only the gates and the interval of an entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WTS_TAS_WORD_W-1:0] ram_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire ram_rd_req;
  output wire [WTS_TAS_RAM_ADDR_W-1:0] ram_rd_addr;
  output wire scan_done;
  output wire [WTS_NUM_TC-1:0] scan_open;
  output wire [WTS_NUM_TC*WINDOW_W-1:0] scan_window;

  function [WINDOW_W-1:0] add_sat;
    input [WINDOW_W-1:0] a;
    input [WINDOW_W-1:0] b;
    reg [WINDOW_W:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      add_sat = sum[WINDOW_W] ? WINDOW_MAX : sum[WINDOW_W-1:0];
    end
  endfunction

  // Read side
  reg scan_busy_q;
  reg [LEN_W-1:0] issue_index_q;
  reg read_q;

  // Entry side, one entry a cycle in list order
  reg data_valid_q;
  reg [WTS_NUM_TC-1:0] data_gates_q;
  reg [WTS_TAS_INTERVAL_W-1:0] data_interval_q;
  reg [LEN_W-1:0] entry_index_q;
  reg [WTS_TAS_INTERVAL_W-1:0] remain_q;
  reg [WTS_NUM_TC-1:0] open_q;
  reg done_q;

  // Window side, one entry behind
  reg span_valid_q;
  reg [WTS_NUM_TC-1:0] span_gates_q;
  reg [WINDOW_W-1:0] span_length_q;
  reg [WTS_NUM_TC-1:0] lead_open_q;
  reg [WTS_NUM_TC*WINDOW_W-1:0] run_q;
  reg [WTS_NUM_TC*WINDOW_W-1:0] first_q;
  reg [WTS_NUM_TC*WINDOW_W-1:0] best_q;
  reg [WTS_NUM_TC*WINDOW_W-1:0] window;
  reg [WTS_NUM_TC*WINDOW_W-1:0] run_sum;
  reg [WINDOW_W-1:0] wrap_length;
  reg window_done_q;
  integer tc;

  wire issue = scan_busy_q && (issue_index_q < scan_len);
  wire [WTS_TAS_INTERVAL_W-1:0] data_step = (data_interval_q < WTS_TAS_MIN_INTERVAL) ?
      WTS_TAS_MIN_INTERVAL : data_interval_q;

  // Entry i runs while some of the cycle is left at its start
  wire entry_runs = (remain_q != {WTS_TAS_INTERVAL_W{1'b0}});
  wire entry_last = (entry_index_q + 1'b1 >= scan_len);
  wire entry_take = data_valid_q && scan_busy_q;

  // The last running entry lasts to the cycle end, which also truncates
  wire entry_to_end = entry_last || (remain_q <= data_step);
  wire [WTS_TAS_INTERVAL_W-1:0] entry_span = entry_to_end ? remain_q : data_step;
  wire [WINDOW_W-1:0] entry_length = (|entry_span[WTS_TAS_INTERVAL_W-1:WINDOW_W]) ?
      WINDOW_MAX : entry_span[WINDOW_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_busy_q <= 1'b0;
      issue_index_q <= {LEN_W{1'b0}};
      read_q <= 1'b0;
      data_valid_q <= 1'b0;
      entry_index_q <= {LEN_W{1'b0}};
      remain_q <= {WTS_TAS_INTERVAL_W{1'b0}};
      open_q <= {WTS_NUM_TC{1'b0}};
      done_q <= 1'b0;
    end else if (scan_start) begin
      scan_busy_q <= 1'b1;
      issue_index_q <= {LEN_W{1'b0}};
      read_q <= 1'b0;
      data_valid_q <= 1'b0;
      entry_index_q <= {LEN_W{1'b0}};
      remain_q <= scan_cycle;
      open_q <= {WTS_NUM_TC{1'b1}};
      done_q <= 1'b0;
    end else begin
      read_q <= issue && ram_grant;
      data_valid_q <= read_q;
      if (issue && ram_grant) begin
        issue_index_q <= issue_index_q + 1'b1;
      end

      // Fold the gates of every running entry, stop at the first that does not run
      if (entry_take) begin
        if (entry_runs) begin
          open_q <= open_q & data_gates_q;
          remain_q <= entry_to_end ? {WTS_TAS_INTERVAL_W{1'b0}} : remain_q - data_step;
          entry_index_q <= entry_index_q + 1'b1;
        end
        if (!entry_runs || entry_last) begin
          scan_busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_q) begin
      data_gates_q <= ram_rd_data[WTS_TAS_WORD_GATES_LSB+:WTS_NUM_TC];
      data_interval_q <= ram_rd_data[WTS_TAS_WORD_INTERVAL_LSB+:WTS_TAS_INTERVAL_W];
    end
  end

  // Hand every running entry to the window side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid_q <= 1'b0;
    end else if (scan_start) begin
      span_valid_q <= 1'b0;
    end else begin
      span_valid_q <= entry_take && entry_runs;
    end
  end

  always @(posedge clk) begin
    span_gates_q  <= data_gates_q;
    span_length_q <= entry_length;
  end

  // Sum the open entries of each class into windows. The run that is open at
  // the cycle end joins the run that opened the cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_open_q <= {WTS_NUM_TC{1'b0}};
      run_q <= {WTS_NUM_TC * WINDOW_W{1'b0}};
      first_q <= {WTS_NUM_TC * WINDOW_W{1'b0}};
      best_q <= {WTS_NUM_TC * WINDOW_W{1'b0}};
      window_done_q <= 1'b0;
    end else if (scan_start) begin
      lead_open_q <= {WTS_NUM_TC{1'b1}};
      run_q <= {WTS_NUM_TC * WINDOW_W{1'b0}};
      first_q <= {WTS_NUM_TC * WINDOW_W{1'b0}};
      best_q <= {WTS_NUM_TC * WINDOW_W{1'b0}};
      window_done_q <= 1'b0;
    end else begin
      window_done_q <= done_q && !span_valid_q;
      for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
        if (span_valid_q) begin
          if (span_gates_q[tc]) begin
            run_q[tc*WINDOW_W+:WINDOW_W] <= run_sum[tc*WINDOW_W+:WINDOW_W];
          end else begin
            run_q[tc*WINDOW_W+:WINDOW_W] <= {WINDOW_W{1'b0}};
            lead_open_q[tc] <= 1'b0;
            if (lead_open_q[tc]) begin
              first_q[tc*WINDOW_W+:WINDOW_W] <= run_q[tc*WINDOW_W+:WINDOW_W];
            end
            if (run_q[tc*WINDOW_W+:WINDOW_W] > best_q[tc*WINDOW_W+:WINDOW_W]) begin
              best_q[tc*WINDOW_W+:WINDOW_W] <= run_q[tc*WINDOW_W+:WINDOW_W];
            end
          end
        end
      end
    end
  end

  // Lengthen each open run, and take the longer of the best window and the
  // run across the cycle end
  always @(*) begin
    for (tc = 0; tc < WTS_NUM_TC; tc = tc + 1) begin
      run_sum[tc*WINDOW_W+:WINDOW_W] = add_sat(run_q[tc*WINDOW_W+:WINDOW_W], span_length_q);
      wrap_length = add_sat(run_q[tc*WINDOW_W+:WINDOW_W], first_q[tc*WINDOW_W+:WINDOW_W]);
      window[tc*WINDOW_W+:WINDOW_W] = (wrap_length > best_q[tc*WINDOW_W+:WINDOW_W]) ?
          wrap_length : best_q[tc*WINDOW_W+:WINDOW_W];
    end
  end

  assign ram_rd_req  = issue;
  assign ram_rd_addr = {scan_bank, issue_index_q[INDEX_W-1:0]};
  assign scan_done   = window_done_q;
  assign scan_open   = open_q;
  assign scan_window = window;

endmodule
