// Egress unit checker

module wts_tx_chk #(
    parameter int NUM_PORTS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic bm_rd_valid,
    input logic [509:0] bm_rd,
    input logic [2*NUM_PORTS-1:0] bm_rd_mask,
    input logic [NUM_PORTS-1:0] tx_e_tvalid,
    input logic [NUM_PORTS-1:0] tx_e_tready,
    input logic [NUM_PORTS*64-1:0] tx_e_tdata,
    input logic [NUM_PORTS*8-1:0] tx_e_tkeep,
    input logic [NUM_PORTS-1:0] tx_e_tlast,
    input logic [NUM_PORTS-1:0] tx_e_tuser,
    input logic [NUM_PORTS-1:0] tx_p_tvalid,
    input logic [NUM_PORTS-1:0] tx_p_tready,
    input logic [NUM_PORTS*64-1:0] tx_p_tdata,
    input logic [NUM_PORTS*8-1:0] tx_p_tkeep,
    input logic [NUM_PORTS-1:0] tx_p_tlast,
    input logic [NUM_PORTS-1:0] tx_p_tuser,
    input logic [NUM_PORTS-1:0] csr_port_rst_req,
    input logic [NUM_PORTS-1:0] csr_port_rst,
    input logic [2*NUM_PORTS-1:0] tx_credit,
    input logic [2*NUM_PORTS-1:0] bm_pf_hold,
    input logic [2*NUM_PORTS-1:0] bm_pf_discard,
    input logic [2*NUM_PORTS-1:0] tx_stream_busy
);

  `include "wts_defs.vh"

  localparam int NUM_STREAMS = 2 * NUM_PORTS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Gather both MAC interfaces by stream
  logic [NUM_STREAMS-1:0] tvalid;
  logic [NUM_STREAMS-1:0] tready;
  logic [NUM_STREAMS-1:0] tlast;
  logic [NUM_STREAMS-1:0] tuser;
  logic [NUM_STREAMS-1:0][63:0] tdata;
  logic [NUM_STREAMS-1:0][7:0] tkeep;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      tvalid[2*p] = tx_e_tvalid[p];
      tready[2*p] = tx_e_tready[p];
      tlast[2*p] = tx_e_tlast[p];
      tuser[2*p] = tx_e_tuser[p];
      tdata[2*p] = tx_e_tdata[64*p+:64];
      tkeep[2*p] = tx_e_tkeep[8*p+:8];
      tvalid[2*p+1] = tx_p_tvalid[p];
      tready[2*p+1] = tx_p_tready[p];
      tlast[2*p+1] = tx_p_tlast[p];
      tuser[2*p+1] = tx_p_tuser[p];
      tdata[2*p+1] = tx_p_tdata[64*p+:64];
      tkeep[2*p+1] = tx_p_tkeep[8*p+:8];
    end
  end

  wire [4:0] rd_stream = bm_rd[WTS_RD_STREAM_LSB+:5];

  // A beat read once for several streams names one of them
  a_mask_names_stream :
  assert property (bm_rd_valid |-> bm_rd_mask[rd_stream])
  else $error("wts_tx: beat for stream %0d not in its stream mask", rd_stream);

  c_shared_read :
  cover property (bm_rd_valid && $countones(bm_rd_mask) > 1);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic open_frame;
    int   credits;

    // Track an open frame on the MAC interface
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_frame <= 1'b0;
      end else if (tvalid[s] && tready[s]) begin
        open_frame <= !tlast[s];
      end
    end

    // Count the credits bm holds for the stream
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits <= WTS_TX_CREDITS;
      end else begin
        credits <= credits + int'(tx_credit[s]) - int'(bm_rd_valid && bm_rd_mask[s]);
      end
    end

    a_no_gap :
    assert property (open_frame |-> tvalid[s])
    else $error("wts_tx: stream %0d valid gap inside a frame", s);

    a_stable :
    assert property (tvalid[s] && !tready[s] |=> tvalid[s] && $stable(
        tdata[s]
    ) && $stable(
        tkeep[s]
    ) && $stable(
        tlast[s]
    ) && $stable(
        tuser[s]
    ))
    else $error("wts_tx: stream %0d word changed before it was accepted", s);

    a_keep_contiguous :
    assert property (tvalid[s] |-> (tkeep[s] != 8'h00) && (((tkeep[s] + 8'h01) & tkeep[s]) == 8'h00))
    else $error("wts_tx: stream %0d tkeep %02h not contiguous from bit 0", s, tkeep[s]);

    a_keep_full :
    assert property (tvalid[s] && !tlast[s] |-> tkeep[s] == 8'hFF)
    else $error("wts_tx: stream %0d partial word %02h before the last", s, tkeep[s]);

    a_user_on_last :
    assert property (tvalid[s] && tuser[s] |-> tlast[s])
    else $error("wts_tx: stream %0d error marker on a word that is not last", s);

    a_idle_in_reset :
    assert property (csr_port_rst[s/2] |-> !tvalid[s])
    else $error("wts_tx: stream %0d valid while its port is in reset", s);

    a_credit_bound :
    assert property (credits <= WTS_TX_CREDITS)
    else $error("wts_tx: stream %0d returned more credits than beats", s);

    a_credit_used :
    assert property (credits >= 0)
    else $error("wts_tx: stream %0d got a beat without a credit", s);

    c_error_marker :
    cover property (tvalid[s] && tready[s] && tuser[s]);
  end

  // Held frames of the express prefetch and of opened cut-through copies
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_hold
    a_hold_on_idle :
    assert property ($rose(bm_pf_hold[s]) |-> $past(!tx_stream_busy[s]))
    else $error("wts_tx: stream %0d hold raised while the stream is busy", s);

    a_hold_no_start :
    assert property (bm_pf_hold[s] && !$past(tvalid[s]) |-> !tvalid[s])
    else $error("wts_tx: stream %0d frame started while held", s);

    a_discard_held :
    assert property (bm_pf_discard[s] |-> bm_pf_hold[s])
    else $error("wts_tx: stream %0d discard without hold", s);

    // A reset request empties the output queue, held beats included, so a
    // held frame seen by a request must end with a discard, never a release
    logic held_flushed;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_flushed <= 1'b0;
      end else begin
        held_flushed <= !bm_pf_discard[s] && (held_flushed ||
            ((csr_port_rst_req[s/2] || csr_port_rst[s/2]) && bm_pf_hold[s]));
      end
    end

    a_held_reset_discard :
    assert property (held_flushed |-> bm_pf_hold[s])
    else $error("wts_tx: stream %0d released a held frame that a port reset emptied", s);

    a_hold_not_in_reset :
    assert property ($rose(bm_pf_hold[s]) |-> $past(!csr_port_rst_req[s/2] && !csr_port_rst[s/2]))
    else $error("wts_tx: stream %0d hold raised while its port reset is requested", s);

    c_held_reset :
    cover property ((csr_port_rst_req[s/2] && !csr_port_rst[s/2]) && bm_pf_hold[s]);

    c_held_discarded :
    cover property (bm_pf_discard[s]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // Express word inside an open preemptable frame, then its next word
    wire express_word = tvalid[2*p] && tready[2*p];
    wire preemptable_word = tvalid[2*p+1] && tready[2*p+1];
    wire preempted = g_stream[2*p+1].open_frame && express_word;

    c_preempted_resumed :
    cover property (preempted ##[1:$] preemptable_word);
  end

endmodule

bind wts_tx wts_tx_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_wts_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bm_rd_valid(bm_rd_valid),
    .bm_rd(bm_rd),
    .bm_rd_mask(bm_rd_mask),
    .tx_e_tvalid(tx_e_tvalid),
    .tx_e_tready(tx_e_tready),
    .tx_e_tdata(tx_e_tdata),
    .tx_e_tkeep(tx_e_tkeep),
    .tx_e_tlast(tx_e_tlast),
    .tx_e_tuser(tx_e_tuser),
    .tx_p_tvalid(tx_p_tvalid),
    .tx_p_tready(tx_p_tready),
    .tx_p_tdata(tx_p_tdata),
    .tx_p_tkeep(tx_p_tkeep),
    .tx_p_tlast(tx_p_tlast),
    .tx_p_tuser(tx_p_tuser),
    .csr_port_rst_req(csr_port_rst_req),
    .csr_port_rst(csr_port_rst),
    .tx_credit(tx_credit),
    .bm_pf_hold(bm_pf_hold),
    .bm_pf_discard(bm_pf_discard),
    .tx_stream_busy(tx_stream_busy)
);
