// Gate list switchover formal harness

module wts_tas_gcl_fv (
    input logic clk
);

  localparam int LIST_DEPTH = 4;

  (* anyseq *) logic [77:0] lead_time;
  (* anyseq *) logic lead_step;
  (* anyseq *) logic [35:0] lead_off;
  (* anyseq *) logic [35:0] lead_off_prev;
  (* anyseq *) logic [35:0] guard_off;
  (* anyseq *) logic admin_enable;
  (* anyseq *) logic [7:0] admin_gates;
  (* anyseq *) logic [8:0] admin_len;
  (* anyseq *) logic [31:0] admin_cycle;
  (* anyseq *) logic [31:0] admin_ext;
  (* anyseq *) logic [77:0] admin_base;
  (* anyseq *) logic change_req;
  (* anyseq *) logic want_take;
  (* anyseq *) logic want_result;
  (* anyseq *) logic [77:0] result_change;
  (* anyseq *) logic [77:0] result_skip;
  (* anyseq *) logic result_past;
  (* anyseq *) logic want_table;
  (* anyseq *) logic tbl_write;
  (* anyseq *) logic tbl_oper;
  (* anyseq *) logic [7:0] tbl_entry;
  (* anyseq *) logic [41:0] tbl_wdata;
  (* anyseq *) logic [15:0] hold_advance;
  (* anyseq *) logic [15:0] release_advance;

  logic rst_n;
  logic job_req;
  logic [77:0] job_request;
  logic [77:0] job_base;
  logic [31:0] job_cycle;
  logic [31:0] job_ext;
  logic div_busy;
  logic table_busy;
  logic tbl_done;
  logic [41:0] tbl_rdata;
  logic [3:0] tbl_status;
  logic [7:0] gate_state;
  logic gate_hold;
  logic guard_on;
  logic [7:0] never_close;
  // The window limits are not part of the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic [8*16-1:0] oper_window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic close_valid;
  logic [8*20-1:0] close_report;
  logic next_valid;
  logic [29:0] next_ns;
  logic [7:0] next_gates;
  logic irq_change;
  logic irq_error;
  logic [4:0] status;
  logic [8:0] oper_len;
  logic [31:0] oper_cycle;
  logic [31:0] oper_ext;
  logic [77:0] oper_base;
  logic [77:0] change_time;
  logic [31:0] change_errors;
  logic init_done;

  // One divider job and one table request at a time
  wire job_taken = rst_n && job_req && want_take && !div_busy;
  wire result_valid = rst_n && div_busy && want_result;
  wire tbl_valid = rst_n && want_table && !table_busy;

  // Start in reset
  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      div_busy   <= 1'b0;
      table_busy <= 1'b0;
    end else begin
      div_busy   <= (div_busy && !result_valid) || job_taken;
      table_busy <= (table_busy && !tbl_done) || tbl_valid;
    end
  end

  wts_tas_gcl #(
      .LIST_DEPTH(LIST_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .lead_time(lead_time),
      .lead_off(lead_off),
      .lead_off_prev(lead_off_prev),
      .lead_step(lead_step),
      .guard_off(guard_off),
      .admin_enable(admin_enable),
      .admin_gates(admin_gates),
      .admin_len(admin_len),
      .admin_cycle(admin_cycle),
      .admin_ext(admin_ext),
      .admin_base(admin_base),
      .change_req(change_req),
      .hold_advance(hold_advance),
      .release_advance(release_advance),
      .job_req(job_req),
      .job_request(job_request),
      .job_base(job_base),
      .job_cycle(job_cycle),
      .job_ext(job_ext),
      .job_taken(job_taken),
      .result_valid(result_valid),
      .result_change(result_change),
      .result_skip(result_skip),
      .result_past(result_past),
      .tbl_valid(tbl_valid),
      .tbl_write(tbl_write),
      .tbl_oper(tbl_oper),
      .tbl_entry(tbl_entry),
      .tbl_wdata(tbl_wdata),
      .tbl_done(tbl_done),
      .tbl_rdata(tbl_rdata),
      .tbl_status(tbl_status),
      .gate_state(gate_state),
      .gate_hold(gate_hold),
      .guard_on(guard_on),
      .never_close(never_close),
      .oper_window(oper_window),
      .close_valid(close_valid),
      .close_report(close_report),
      .next_valid(next_valid),
      .next_ns(next_ns),
      .next_gates(next_gates),
      .irq_change(irq_change),
      .irq_error(irq_error),
      .status(status),
      .oper_len(oper_len),
      .oper_cycle(oper_cycle),
      .oper_ext(oper_ext),
      .oper_base(oper_base),
      .change_time(change_time),
      .change_errors(change_errors),
      .init_done(init_done)
  );

endmodule

// Switchover properties, bound into the list control
module wts_tas_gcl_fv_chk #(
    parameter int LIST_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic oper_bank_q,
    input logic switch_now,
    input logic pend_swap_q,
    input logic copy_write,
    input logic [$clog2(LIST_DEPTH)-1:0] copy_index_q,
    input logic tbl_serve,
    input logic tbl_write_q,
    input logic tbl_oper_q,
    input logic [$clog2(LIST_DEPTH)-1:0] tbl_entry_q
);

  logic bank_before;
  logic swap_before;
  logic [LIST_DEPTH-1:0] written_since_switch;

  // Admin entries written by software since the last swap
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_before <= 1'b0;
      swap_before <= 1'b0;
      written_since_switch <= '0;
    end else begin
      bank_before <= oper_bank_q;
      swap_before <= switch_now && pend_swap_q;
      if (switch_now && pend_swap_q) begin
        written_since_switch <= '0;
      end else if (tbl_serve && tbl_write_q && !tbl_oper_q) begin
        written_since_switch[tbl_entry_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_bank_at_switch : assert (oper_bank_q == bank_before || swap_before);
      a_copy_keeps_writes : assert (!copy_write || !written_since_switch[copy_index_q]);
    end
  end

endmodule

bind wts_tas_gcl wts_tas_gcl_fv_chk #(
    .LIST_DEPTH(LIST_DEPTH)
) u_fv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .oper_bank_q(oper_bank_q),
    .switch_now(switch_now),
    .pend_swap_q(pend_swap_q),
    .copy_write(copy_write),
    .copy_index_q(copy_index_q),
    .tbl_serve(tbl_serve),
    .tbl_write_q(tbl_write_q),
    .tbl_oper_q(tbl_oper_q),
    .tbl_entry_q(tbl_entry_q)
);
