// MAC table ways and match

module wts_fdb_ways (
    clk,
    rst_n,
    init_write,
    init_set,
    da_read,
    da_set,
    da_key,
    sa_read,
    sa_set,
    sa_key,
    engine_read,
    engine_set,
    engine_key,
    engine_write,
    shadow_valid,
    shadow_set,
    shadow_mask,
    shadow_entries,
    ways_free,
    match_hit,
    match_entry,
    match_entries
);

  `include "wts_defs.vh"
  `include "wts_fdb.vh"

  localparam integer SET_BITS_W = WTS_FDB_WAYS * WTS_FDB_ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire init_write;
  input wire [WTS_FDB_SET_W-1:0] init_set;
  input wire da_read;
  input wire [WTS_FDB_SET_W-1:0] da_set;
  input wire [WTS_FDB_KEY_W-1:0] da_key;
  input wire sa_read;
  input wire [WTS_FDB_SET_W-1:0] sa_set;
  input wire [WTS_FDB_KEY_W-1:0] sa_key;
  input wire engine_read;
  input wire [WTS_FDB_SET_W-1:0] engine_set;
  input wire [WTS_FDB_KEY_W-1:0] engine_key;
  input wire engine_write;
  input wire shadow_valid;
  input wire [WTS_FDB_SET_W-1:0] shadow_set;
  input wire [WTS_FDB_WAYS-1:0] shadow_mask;
  input wire [SET_BITS_W-1:0] shadow_entries;
  output wire ways_free;
  output reg [WTS_FDB_WAYS-1:0] match_hit;
  output reg [WTS_FDB_ENTRY_W-1:0] match_entry;
  output reg [SET_BITS_W-1:0] match_entries;

  reg [WTS_FDB_SET_W-1:0] ram_set;
  reg [WTS_FDB_KEY_W-1:0] read_key;
  reg [WTS_FDB_READ_W-1:0] read_kind;
  reg [WTS_FDB_WAYS-1:0] ram_en;
  reg ram_we;
  wire [SET_BITS_W-1:0] ram_rdata;
  reg [WTS_FDB_SET_W-1:0] match_set;
  reg [WTS_FDB_KEY_W-1:0] match_key;
  reg [WTS_FDB_ENTRY_W-1:0] way_entry;
  reg [WTS_FDB_READ_W-1:0] match_kind;
  integer way;
  genvar g;

  assign ways_free = !init_write && !da_read && !sa_read;

  // Select the way address
  always @(*) begin
    ram_set = engine_set;
    read_key = engine_key;
    read_kind = WTS_FDB_READ_NONE;
    ram_en = {WTS_FDB_WAYS{1'b0}};
    ram_we = 1'b0;
    if (init_write) begin
      ram_set = init_set;
      ram_en  = {WTS_FDB_WAYS{1'b1}};
      ram_we  = 1'b1;
    end else if (da_read) begin
      ram_set = da_set;
      read_key = da_key;
      read_kind = WTS_FDB_READ_DA;
      ram_en = {WTS_FDB_WAYS{1'b1}};
    end else if (sa_read) begin
      ram_set = sa_set;
      read_key = sa_key;
      read_kind = WTS_FDB_READ_SA;
      ram_en = {WTS_FDB_WAYS{1'b1}};
    end else if (engine_write) begin
      ram_set = shadow_set;
      ram_en  = shadow_mask;
      ram_we  = 1'b1;
    end else if (engine_read) begin
      read_kind = WTS_FDB_READ_ENGINE;
      ram_en = {WTS_FDB_WAYS{1'b1}};
    end
  end

  // Instantiate one RAM per way
  generate
    for (g = 0; g < WTS_FDB_WAYS; g = g + 1) begin : g_way
      wire [WTS_FDB_ENTRY_W-1:0] way_wdata;

      assign way_wdata = init_write ? {WTS_FDB_ENTRY_W{1'b0}} :
          shadow_entries[g*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];

      wts_ram_1rw #(
          .WIDTH(WTS_FDB_ENTRY_W),
          .DEPTH(WTS_FDB_SETS)
      ) u_ram (
          .clk(clk),
          .en(ram_en[g]),
          .we(ram_we),
          .addr(ram_set),
          .wdata(way_wdata),
          .rdata(ram_rdata[g*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W])
      );
    end
  endgenerate

  // Remember what was read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_kind <= WTS_FDB_READ_NONE;
    end else begin
      match_kind <= read_kind;
    end
  end

  always @(posedge clk) begin
    if (read_kind != WTS_FDB_READ_NONE) begin
      match_set <= ram_set;
      match_key <= read_key;
    end
  end

  // Take staged ways from the shadow, then compare keys. A staged set is newer
  // than the RAM until its write lands, which traffic can hold back for many slots.
  always @(*) begin
    match_hit = {WTS_FDB_WAYS{1'b0}};
    match_entry = {WTS_FDB_ENTRY_W{1'b0}};
    match_entries = ram_rdata;
    for (way = 0; way < WTS_FDB_WAYS; way = way + 1) begin
      if (shadow_valid && shadow_mask[way] && shadow_set == match_set) begin
        match_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W] =
            shadow_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
      end
      way_entry = match_entries[way*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
      if (match_kind != WTS_FDB_READ_NONE && way_entry[WTS_FDB_VALID_LSB] &&
          way_entry[WTS_FDB_MAC_LSB+:WTS_FDB_KEY_W] == match_key) begin
        match_hit[way] = 1'b1;
        match_entry = match_entry | way_entry;
      end
    end
  end

endmodule
