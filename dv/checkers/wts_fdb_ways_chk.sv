// MAC way checks

module wts_fdb_ways_chk (
    input logic clk,
    input logic rst_n,
    input logic init_write,
    input logic da_read,
    input logic sa_read,
    input logic engine_read,
    input logic engine_write,
    input logic shadow_valid,
    input logic [3:0] shadow_mask,
    input logic [299:0] shadow_entries,
    input logic [3:0] match_hit
);

  `include "wts_defs.vh"
  `include "wts_fdb.vh"

  function automatic logic duplicate_key(input logic [299:0] entries);
    logic [WTS_FDB_ENTRY_W-1:0] first;
    logic [WTS_FDB_ENTRY_W-1:0] second;
    duplicate_key = 1'b0;
    for (int i = 0; i < WTS_FDB_WAYS; i++) begin
      for (int j = i + 1; j < WTS_FDB_WAYS; j++) begin
        first  = entries[i*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
        second = entries[j*WTS_FDB_ENTRY_W+:WTS_FDB_ENTRY_W];
        if (first[WTS_FDB_VALID_LSB] && second[WTS_FDB_VALID_LSB] &&
            first[WTS_FDB_KEY_W-1:0] == second[WTS_FDB_KEY_W-1:0]) begin
          duplicate_key = 1'b1;
        end
      end
    end
  endfunction

  a_one_user_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_write, da_read, sa_read, engine_read, engine_write}
  ));

  a_one_hot_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_hit));

  a_write_from_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_write |-> shadow_valid && shadow_mask != 0);

  a_no_duplicate_written :
  assert property (@(posedge clk) disable iff (!rst_n) engine_write |-> !duplicate_key(
      shadow_entries
  ));

endmodule

bind wts_fdb_ways wts_fdb_ways_chk u_wts_fdb_ways_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_write(init_write),
    .da_read(da_read),
    .sa_read(sa_read),
    .engine_read(engine_read),
    .engine_write(engine_write),
    .shadow_valid(shadow_valid),
    .shadow_mask(shadow_mask),
    .shadow_entries(shadow_entries),
    .match_hit(match_hit)
);
