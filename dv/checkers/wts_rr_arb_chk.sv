// Round-robin arbiter checker

module wts_rr_arb_chk #(
    parameter int N = 4,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    input logic [N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Grant shape
  a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("wts_rr_arb: grant %b not one-hot", grant);

  a_grant_requested :
  assert property ((grant & ~req) == '0)
  else $error("wts_rr_arb: grant %b without request %b", grant, req);

  a_grant_when_requested :
  assert property (|req |-> |grant)
  else $error("wts_rr_arb: requests %b without grant", req);

  a_grant_index :
  assert property (|grant |-> grant[grant_index])
  else $error("wts_rr_arb: index %0d does not match grant %b", grant_index, grant);

  // Count used grants that passed over a waiting requester
  int unsigned passed_over[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '{default: 0};
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          passed_over[i] <= 0;
        end else if (advance && |grant) begin
          passed_over[i] <= passed_over[i] + 1;
        end
      end
    end
  end

  // Bound the wait of a held request
  for (genvar i = 0; i < N; i++) begin : g_fair
    a_no_starvation :
    assert property (passed_over[i] < N)
    else $error("wts_rr_arb: requester %0d passed over %0d times", i, passed_over[i]);
  end

  // Record the requesters granted since reset
  logic [N-1:0] granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted <= '0;
    end else begin
      granted <= granted | grant;
    end
  end

  c_every_requester_granted :
  cover property (&granted);
  c_all_requesting :
  cover property (&req);

endmodule

bind wts_rr_arb wts_rr_arb_chk #(
    .N(N)
) u_wts_rr_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .advance(advance),
    .grant(grant),
    .grant_index(grant_index)
);
