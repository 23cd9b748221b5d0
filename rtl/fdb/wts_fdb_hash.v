// MAC table set hash

module wts_fdb_hash (
    key,
    set
);

  `include "wts_defs.vh"
  `include "wts_fdb.vh"

  localparam integer CHUNKS = (WTS_FDB_KEY_W + WTS_FDB_SET_W - 1) / WTS_FDB_SET_W;
  localparam integer PADDED_W = CHUNKS * WTS_FDB_SET_W;

  input wire [WTS_FDB_KEY_W-1:0] key;
  output reg [WTS_FDB_SET_W-1:0] set;

  wire [PADDED_W-1:0] padded_key = {{(PADDED_W - WTS_FDB_KEY_W) {1'b0}}, key};
  integer chunk;

  // Fold the key in 11-bit chunks
  always @(*) begin
    set = {WTS_FDB_SET_W{1'b0}};
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      set = set ^ padded_key[chunk*WTS_FDB_SET_W+:WTS_FDB_SET_W];
    end
  end

endmodule
