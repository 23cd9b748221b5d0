// Update engine with a registered init_done

module wts_fdb_update_env (
    clk,
    rst_n,
    init_next,
    ways_free,
    match_hit,
    match_entry,
    match_entries,
    engine_read,
    engine_set,
    engine_key,
    engine_write,
    shadow_valid,
    shadow_set,
    shadow_mask,
    shadow_entries,
    learn_push,
    learn_key,
    learn_set,
    learn_port,
    probe_key,
    probe_pending,
    csr_aging_en,
    csr_aging_time,
    mgmt_start,
    mgmt_job,
    mgmt_index,
    mgmt_wdata,
    mgmt_ack,
    mgmt_status,
    mgmt_rdata,
    learn_fail
);

  `include "wts_defs.vh"
  `include "wts_regs.vh"
  `include "wts_fdb.vh"

  localparam integer SET_BITS_W = WTS_FDB_WAYS * WTS_FDB_ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire init_next;
  input wire ways_free;
  input wire [WTS_FDB_WAYS-1:0] match_hit;
  input wire [WTS_FDB_ENTRY_W-1:0] match_entry;
  input wire [SET_BITS_W-1:0] match_entries;
  output wire engine_read;
  output wire [WTS_FDB_SET_W-1:0] engine_set;
  output wire [WTS_FDB_KEY_W-1:0] engine_key;
  output wire engine_write;
  output wire shadow_valid;
  output wire [WTS_FDB_SET_W-1:0] shadow_set;
  output wire [WTS_FDB_WAYS-1:0] shadow_mask;
  output wire [SET_BITS_W-1:0] shadow_entries;
  input wire learn_push;
  input wire [WTS_FDB_KEY_W-1:0] learn_key;
  input wire [WTS_FDB_SET_W-1:0] learn_set;
  input wire [WTS_PORT_W-1:0] learn_port;
  input wire [WTS_FDB_KEY_W-1:0] probe_key;
  output wire probe_pending;
  input wire csr_aging_en;
  input wire [32-1:0] csr_aging_time;
  input wire mgmt_start;
  input wire [WTS_FDB_JOB_W-1:0] mgmt_job;
  input wire [WTS_FDB_SET_W+WTS_FDB_WAY_W-1:0] mgmt_index;
  input wire [WTS_TBL_DATA_W-1:0] mgmt_wdata;
  output wire mgmt_ack;
  output wire [WTS_TBL_STATUS_W-1:0] mgmt_status;
  output wire [WTS_TBL_DATA_W-1:0] mgmt_rdata;
  output wire learn_fail;

  // The sweep flag of wts_fdb is a flop cleared by reset, and any sequence
  // of such a flop can be driven through init_next.
  reg env_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_init_done <= 1'b0;
    end else begin
      env_init_done <= init_next;
    end
  end

  wts_fdb_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(env_init_done),
      .ways_free(ways_free),
      .match_hit(match_hit),
      .match_entry(match_entry),
      .match_entries(match_entries),
      .engine_read(engine_read),
      .engine_set(engine_set),
      .engine_key(engine_key),
      .engine_write(engine_write),
      .shadow_valid(shadow_valid),
      .shadow_set(shadow_set),
      .shadow_mask(shadow_mask),
      .shadow_entries(shadow_entries),
      .learn_push(learn_push),
      .learn_key(learn_key),
      .learn_set(learn_set),
      .learn_port(learn_port),
      .probe_key(probe_key),
      .probe_pending(probe_pending),
      .csr_aging_en(csr_aging_en),
      .csr_aging_time(csr_aging_time),
      .mgmt_start(mgmt_start),
      .mgmt_job(mgmt_job),
      .mgmt_index(mgmt_index),
      .mgmt_wdata(mgmt_wdata),
      .mgmt_ack(mgmt_ack),
      .mgmt_status(mgmt_status),
      .mgmt_rdata(mgmt_rdata),
      .learn_fail(learn_fail)
  );

endmodule
