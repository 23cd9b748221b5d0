// Reset synchronizer

module wts_reset_sync (
    clk,
    rst_n,
    rst_sync_n
);

  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;

  reg reset_meta_n;
  reg reset_q_n;

  // Assert at once, release on the second edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_meta_n <= 1'b0;
      reset_q_n <= 1'b0;
    end else begin
      reset_meta_n <= 1'b1;
      reset_q_n <= reset_meta_n;
    end
  end

  assign rst_sync_n = reset_q_n;

endmodule
