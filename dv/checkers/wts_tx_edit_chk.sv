// Egress edit checker

module wts_tx_edit_chk #(
    parameter int NUM_PORTS = 12,
    localparam int NUM_STREAMS = 2 * NUM_PORTS
) (
    input logic clk,
    input logic rst_n,
    input logic first_s1,
    input logic [NUM_STREAMS-1:0] mask_s1,
    input logic [NUM_STREAMS-1:0] keep_mask_s1,
    input logic [255:0] current_s1,
    input logic [239:0] cur_carry_s1,
    input logic [NUM_STREAMS*240-1:0] st_carry,
    input logic [NUM_STREAMS*5-1:0] st_shift,
    input logic [NUM_STREAMS*2-1:0] st_index,
    input logic [NUM_STREAMS-1:0] st_lagged,
    input logic [NUM_STREAMS-1:0] st_event,
    input logic [NUM_STREAMS*6-1:0] st_pos,
    input logic [NUM_STREAMS-1:0] edit_push_mask,
    input logic edit_push0,
    input logic record_shared
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Model the carry of every stream as written
  logic [239:0] carry_model[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] carry_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_written <= '0;
    end else begin
      carry_written <= carry_written | keep_mask_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (keep_mask_s1[s]) carry_model[s] <= current_s1[255:16];
    end
  end

  // Every stream that keeps a beat of a shared read is in the same frame
  // state and holds the same carry, so the state read over all of them is
  // the state of each
  bit same_ok;
  int bad_stream;

  always_comb begin
    same_ok = 1'b1;
    bad_stream = -1;
    if (!first_s1) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (keep_mask_s1[s] && (carry_written[s] && st_carry[240*s+:240] != carry_model[s] ||
                                st_carry[240*s+:240] != cur_carry_s1)) begin
          same_ok = 1'b0;
          bad_stream = s;
        end
        for (int t = 0; t < NUM_STREAMS; t++) begin
          if (keep_mask_s1[s] && keep_mask_s1[t] &&
              (st_shift[5*s+:5] != st_shift[5*t+:5] || st_index[2*s+:2] != st_index[2*t+:2] ||
               st_lagged[s] != st_lagged[t] || st_event[s] != st_event[t] ||
               st_pos[6*s+:6] != st_pos[6*t+:6])) begin
            same_ok = 1'b0;
            bad_stream = s;
          end
        end
      end
    end
  end

  a_group_state :
  assert property (same_ok)
  else $error("wts_tx_edit: stream %0d takes a shared beat in another frame state", bad_stream);

  // Only streams that took the beat keep it, and entries go only to them
  a_keep_in_mask :
  assert property ((keep_mask_s1 & ~mask_s1) == '0)
  else $error("wts_tx_edit: a stream keeps a beat it did not take");

  a_push_one :
  assert property (edit_push0 |-> edit_push_mask != '0)
  else $error("wts_tx_edit: entry written to no stream");

  c_shared_beat :
  cover property ($countones(keep_mask_s1) > 1);

  c_shared_record :
  cover property (record_shared);

endmodule

bind wts_tx_edit wts_tx_edit_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_tx_edit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .first_s1(first_s1),
    .mask_s1(mask_s1),
    .keep_mask_s1(keep_mask_s1),
    .current_s1(current_s1),
    .cur_carry_s1(cur_carry_s1),
    .st_carry(st_carry),
    .st_shift(st_shift),
    .st_index(st_index),
    .st_lagged(st_lagged),
    .st_event(st_event),
    .st_pos(st_pos),
    .edit_push_mask(edit_push_mask),
    .edit_push0(edit_push0),
    .record_shared($countones(edit_ts_push) > 1)
);
