// Forwarding stand-in for the header pipeline testbench

module tb_hdr_fdb
  import tb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic prs_ph_valid,
    input logic [WTS_PH_W-1:0] prs_ph,
    output logic fdb_fr_valid,
    output logic [WTS_FR_W-1:0] fdb_fr
);

  logic [WTS_FDB_LATENCY-1:0] valid_pipe;
  logic [WTS_FR_W-1:0] fr_pipe[WTS_FDB_LATENCY];

  // Delay the stand-in result by the forwarding latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[WTS_FDB_LATENCY-2:0], prs_ph_valid};
  end

  always_ff @(posedge clk) begin
    fr_pipe[0] <= fdb_standin(prs_ph);
    for (int i = 1; i < WTS_FDB_LATENCY; i++) fr_pipe[i] <= fr_pipe[i-1];
  end

  assign fdb_fr_valid = valid_pipe[WTS_FDB_LATENCY-1];
  assign fdb_fr = fr_pipe[WTS_FDB_LATENCY-1];

endmodule
