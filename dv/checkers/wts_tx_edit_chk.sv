// Egress edit checker

module wts_tx_edit_chk #(
    parameter int NUM_PORTS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic keep_s1,
    input logic first_s1,
    input logic [4:0] stream_s1,
    input logic [255:0] current_s1,
    input logic [255:0] carry_read_s1,
    input logic field_placed
);

  localparam int NUM_STREAMS = 2 * NUM_PORTS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Model the carry of every stream as written
  logic [255:0] carry_model[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] carry_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_written <= '0;
    end else if (keep_s1) begin
      carry_written[stream_s1] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_s1) begin
      carry_model[stream_s1] <= current_s1;
    end
  end

  // Compare the early read, forwarding included
  a_carry_read :
  assert property (keep_s1 && !first_s1 && carry_written[stream_s1]
                   |-> carry_read_s1 == carry_model[stream_s1])
  else $error("wts_tx_edit: carry of stream %0d read stale", stream_s1);

  c_one_step_correction :
  cover property (field_placed);

endmodule

bind wts_tx_edit wts_tx_edit_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_tx_edit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .keep_s1(keep_s1),
    .first_s1(first_s1),
    .stream_s1(stream_s1),
    .current_s1(current_s1),
    .carry_read_s1(carry_read_s1),
    .field_placed(|edit_field_mask)
);
