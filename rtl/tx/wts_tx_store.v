// Egress beat store

module wts_tx_store (
    clk,
    rst_n,
    push0,
    push1,
    push_entry0,
    push_entry1,
    claim0,
    claim1,
    push0_bank,
    alloc_addr0,
    alloc_addr1,
    fetch_req,
    fetch_urgency,
    fetch_bank,
    fetch_addr,
    fetch_grant,
    read_entry0,
    read_entry1
);

  parameter integer NUM_PORTS = 12;

  `include "wts_defs.vh"
  `include "wts_tx.vh"

  localparam integer NUM_STREAMS = 2 * NUM_PORTS;
  localparam integer READ_PORTS = (NUM_PORTS + WTS_TX_PORTS_PER_READ - 1) / WTS_TX_PORTS_PER_READ;

  input wire clk;
  input wire rst_n;
  input wire push0;
  input wire push1;
  input wire [WTS_TXQ_W-1:0] push_entry0;
  input wire [WTS_TXQ_W-1:0] push_entry1;
  input wire [NUM_STREAMS-1:0] claim0;
  input wire [NUM_STREAMS-1:0] claim1;
  output wire push0_bank;
  output wire [WTS_TX_ENTRY_W-1:0] alloc_addr0;
  output wire [WTS_TX_ENTRY_W-1:0] alloc_addr1;
  input wire [NUM_STREAMS-1:0] fetch_req;
  input wire [NUM_STREAMS*WTS_TX_URGENCY_W-1:0] fetch_urgency;
  input wire [NUM_STREAMS-1:0] fetch_bank;
  input wire [NUM_STREAMS*WTS_TX_ENTRY_W-1:0] fetch_addr;
  output wire [NUM_STREAMS-1:0] fetch_grant;
  output wire [READ_PORTS*WTS_TXQ_W-1:0] read_entry0;
  output wire [READ_PORTS*WTS_TXQ_W-1:0] read_entry1;

  // Alternate the bank of the first entry of each write, and put a second
  // entry into the other bank, so both banks take half the writes and each
  // can serve one read per cycle
  reg  first_bank;
  wire stored0 = push0 && (claim0 != {NUM_STREAMS{1'b0}});
  wire stored1 = push1 && (claim1 != {NUM_STREAMS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_bank <= 1'b0;
    end else if (stored0 != stored1) begin
      first_bank <= !first_bank;
    end
  end

  assign push0_bank = first_bank;

  wire [WTS_TX_ENTRY_W-1:0] bank_alloc_addr[0:1];
  wire [NUM_STREAMS-1:0] bank_grant[0:1];
  wire [READ_PORTS*WTS_TXQ_W-1:0] bank_read_entry[0:1];
  genvar b;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire takes_first = (first_bank == b[0]);

      wts_tx_bank #(
          .NUM_PORTS(NUM_PORTS)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .push(takes_first ? push0 : push1),
          .push_entry(takes_first ? push_entry0 : push_entry1),
          .claim(takes_first ? claim0 : claim1),
          .alloc_addr(bank_alloc_addr[b]),
          .fetch_req(fetch_req & (b[0] ? fetch_bank : ~fetch_bank)),
          .fetch_urgency(fetch_urgency),
          .fetch_addr(fetch_addr),
          .fetch_grant(bank_grant[b]),
          .read_entry(bank_read_entry[b])
      );
    end
  endgenerate

  assign alloc_addr0 = bank_alloc_addr[first_bank];
  assign alloc_addr1 = bank_alloc_addr[!first_bank];
  assign fetch_grant = bank_grant[0] | bank_grant[1];
  assign read_entry0 = bank_read_entry[0];
  assign read_entry1 = bank_read_entry[1];

endmodule
