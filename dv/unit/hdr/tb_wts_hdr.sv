// Header pipeline testbench

module tb_wts_hdr;

  import tb_hdr_pkg::*;

  localparam int ACK_TIMEOUT = 20000;
  // Longest wait of a table request, from its valid cycle to its ack
  localparam int SID_TABLE_BOUND = 72;

  // Clock, reset and slot phase
  logic clk;
  logic rst_n = 1'b0;
  logic rx_slot_first;
  longint unsigned cycle;

  always begin
    clk = 1'b0;
    #1;
    clk = 1'b1;
    #1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_slot_first <= 1'b1;
    else rx_slot_first <= ~rx_slot_first;
  end

  // Unit inputs
  logic rx_hdr_valid;
  logic [WTS_HDR_W-1:0] rx_hdr;
  logic rx_end_valid;
  logic [WTS_END_W-1:0] rx_end;
  logic [NUM_PORTS-1:0] csr_port_stag = '0;
  logic [NUM_PORTS*WTS_VID_W-1:0] csr_port_pvid = '0;
  logic [NUM_PORTS*WTS_PCP_W-1:0] csr_port_default_pcp = '0;
  logic [WTS_ETYPE_W-1:0] csr_rtag_etype = WTS_RTAG_ETYPE_DEFAULT;
  logic csr_tbl_valid = 1'b0;
  logic [WTS_TBL_ID_W-1:0] csr_tbl_id = '0;
  logic [WTS_TBL_OP_W-1:0] csr_tbl_op = '0;
  logic [WTS_TBL_INDEX_W-1:0] csr_tbl_index = '0;
  logic [WTS_TBL_DATA_W-1:0] csr_tbl_wdata = '0;
  logic csr_reg_valid = 1'b0;
  logic csr_reg_write = 1'b0;
  logic [WTS_AXI_ADDR_W-1:0] csr_reg_addr = '0;
  logic [WTS_AXI_DATA_W-1:0] csr_reg_wdata = '0;
  logic [WTS_REG_UNITS-1:0] csr_reg_sel = '0;
  logic [WTS_TIME_W-1:0] ptp_time = '0;

  // Unit outputs
  logic prs_ph_valid;
  logic [WTS_PH_W-1:0] prs_ph;
  logic prs_end_valid;
  logic [WTS_END_W-1:0] prs_end;
  logic prs_tbl_ack;
  logic [WTS_TBL_DATA_W-1:0] prs_tbl_rdata;
  logic [WTS_TBL_STATUS_W-1:0] prs_tbl_status;
  logic prs_init_done;
  logic fdb_fr_valid;
  logic [WTS_FR_W-1:0] fdb_fr;
  logic psfp_reg_ack;
  logic [WTS_AXI_DATA_W-1:0] psfp_reg_rdata;
  logic psfp_reg_err;
  logic psfp_tbl_ack;
  logic [WTS_TBL_DATA_W-1:0] psfp_tbl_rdata;
  logic [WTS_TBL_STATUS_W-1:0] psfp_tbl_status;
  logic psfp_sf_valid;
  logic [WTS_SF_W-1:0] psfp_sf;
  logic psfp_end_valid;
  logic [WTS_END_W-1:0] psfp_end;
  logic psfp_stat_valid;
  logic [WTS_PSFPS_W-1:0] psfp_stat;
  logic psfp_init_done;
  logic psfp_irq_blocked;
  logic frer_reg_ack;
  logic [WTS_AXI_DATA_W-1:0] frer_reg_rdata;
  logic frer_reg_err;
  logic frer_tbl_ack;
  logic [WTS_TBL_DATA_W-1:0] frer_tbl_rdata;
  logic [WTS_TBL_STATUS_W-1:0] frer_tbl_status;
  logic frer_dec_valid;
  logic [WTS_DEC_W-1:0] frer_dec;
  logic frer_end_valid;
  logic [WTS_END_W-1:0] frer_end;
  logic frer_stat_valid;
  logic [WTS_FRERS_W-1:0] frer_stat;
  logic frer_init_done;
  logic frer_irq_latent;

  wts_prs #(
      .NUM_PORTS(NUM_PORTS)
  ) u_prs (
      .clk(clk),
      .rst_n(rst_n),
      .rx_hdr_valid(rx_hdr_valid),
      .rx_hdr(rx_hdr),
      .rx_end_valid(rx_end_valid),
      .rx_end(rx_end),
      .rx_slot_first(rx_slot_first),
      .csr_port_stag(csr_port_stag),
      .csr_port_pvid(csr_port_pvid),
      .csr_port_default_pcp(csr_port_default_pcp),
      .csr_rtag_etype(csr_rtag_etype),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .prs_end_valid(prs_end_valid),
      .prs_end(prs_end),
      .prs_tbl_ack(prs_tbl_ack),
      .prs_tbl_rdata(prs_tbl_rdata),
      .prs_tbl_status(prs_tbl_status),
      .prs_init_done(prs_init_done)
  );

  tb_hdr_fdb u_fdb (
      .clk(clk),
      .rst_n(rst_n),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .fdb_fr_valid(fdb_fr_valid),
      .fdb_fr(fdb_fr)
  );

  wts_psfp #(
      .NUM_PORTS(NUM_PORTS)
  ) u_psfp (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel[WTS_REG_SEL_PSFP]),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .prs_end_valid(prs_end_valid),
      .prs_end(prs_end),
      .rx_slot_first(rx_slot_first),
      .ptp_time(ptp_time),
      .ptp_lead_time(ptp_time),
      .ptp_lead_step(1'b0),
      .psfp_reg_ack(psfp_reg_ack),
      .psfp_reg_rdata(psfp_reg_rdata),
      .psfp_reg_err(psfp_reg_err),
      .psfp_tbl_ack(psfp_tbl_ack),
      .psfp_tbl_rdata(psfp_tbl_rdata),
      .psfp_tbl_status(psfp_tbl_status),
      .psfp_sf_valid(psfp_sf_valid),
      .psfp_sf(psfp_sf),
      .psfp_end_valid(psfp_end_valid),
      .psfp_end(psfp_end),
      .psfp_stat_valid(psfp_stat_valid),
      .psfp_stat(psfp_stat),
      .psfp_init_done(psfp_init_done),
      .psfp_irq_blocked(psfp_irq_blocked)
  );

  wts_frer #(
      .NUM_PORTS(NUM_PORTS)
  ) u_frer (
      .clk(clk),
      .rst_n(rst_n),
      .csr_reg_valid(csr_reg_valid),
      .csr_reg_write(csr_reg_write),
      .csr_reg_addr(csr_reg_addr),
      .csr_reg_wdata(csr_reg_wdata),
      .csr_reg_sel(csr_reg_sel[WTS_REG_SEL_FRER]),
      .csr_tbl_valid(csr_tbl_valid),
      .csr_tbl_id(csr_tbl_id),
      .csr_tbl_op(csr_tbl_op),
      .csr_tbl_index(csr_tbl_index),
      .csr_tbl_wdata(csr_tbl_wdata),
      .prs_ph_valid(prs_ph_valid),
      .prs_ph(prs_ph),
      .psfp_sf_valid(psfp_sf_valid),
      .psfp_sf(psfp_sf),
      .fdb_fr_valid(fdb_fr_valid),
      .fdb_fr(fdb_fr),
      .psfp_end_valid(psfp_end_valid),
      .psfp_end(psfp_end),
      .rx_slot_first(rx_slot_first),
      .ptp_time(ptp_time),
      .frer_reg_ack(frer_reg_ack),
      .frer_reg_rdata(frer_reg_rdata),
      .frer_reg_err(frer_reg_err),
      .frer_tbl_ack(frer_tbl_ack),
      .frer_tbl_rdata(frer_tbl_rdata),
      .frer_tbl_status(frer_tbl_status),
      .frer_dec_valid(frer_dec_valid),
      .frer_dec(frer_dec),
      .frer_end_valid(frer_end_valid),
      .frer_end(frer_end),
      .frer_stat_valid(frer_stat_valid),
      .frer_stat(frer_stat),
      .frer_init_done(frer_init_done),
      .frer_irq_latent(frer_irq_latent)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 40) $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // Reference model state
  sid_entry_t sid_table[WTS_SID_ENTRIES_TB];
  localparam int WTS_SID_ENTRIES_TB = 2048;
  filter_t filters[1024];
  bit blocked[1024];
  gen_t gens[1024];

  typedef struct {
    bit applies;
    bit pass;
    bit block_en;
    bit [9:0] handle;
    bit [10:0] max_sdu;
    bit metered;
  } context_t;
  context_t contexts[NUM_STREAMS];

  typedef struct {
    bit applies;
    int index;
    bit rtag;
    bit [15:0] seq;
    bit drop;
  } rcv_context_t;
  rcv_context_t rcv_contexts[NUM_STREAMS];
  rcv_t rcvs[NUM_RECOVERY];
  bit [3:0] exp_rcv[NUM_RECOVERY][$];
  bit [3:0] got_rcv[NUM_RECOVERY][$];
  int latent_events;
  int latent_irqs;

  // Latent errors the model expects, by the microsecond of their test, and
  // frames that met a latent test or reset in their own microsecond or the one before
  longint exp_latent[NUM_RECOVERY][$];
  int latent_function_events[NUM_RECOVERY];
  longint exp_latent_reset[NUM_RECOVERY][$];
  int latent_reset_events;
  int latent_reset_function_events[NUM_RECOVERY];
  int frames_before_test;
  int frames_at_test;
  int frames_before_reset;
  int frames_at_reset;
  localparam int LATENT_LAG_US = 4;

  localparam int RECORD_W = (WTS_PH_W > WTS_DEC_W) ? WTS_PH_W : WTS_DEC_W;

  typedef struct {
    longint unsigned   at;
    bit [RECORD_W-1:0] value;
  } expect_t;

  expect_t exp_ph[$];
  expect_t exp_sf[$];
  expect_t exp_dec[$];
  expect_t exp_prs_end[$];
  expect_t exp_psfp_end[$];
  expect_t exp_frer_end[$];
  expect_t exp_irq[$];
  bit [WTS_PSFPS_W-1:0] exp_psfp_stat[$];
  bit [WTS_FRERS_HANDLE_W-1:0] exp_frer_stat[$];
  int sid_hits = 0;

  function automatic bit [11:0] port_pvid(int port);
    return csr_port_pvid[port*12+:12];
  endfunction

  function automatic bit [2:0] port_pcp(int port);
    return csr_port_default_pcp[port*3+:3];
  endfunction

  // Lookup by key, null identification first
  function automatic bit sid_find(bit smac, bit [11:0] vid, bit [47:0] mac,
                                  output bit [9:0] handle);
    for (int half = 0; half < 2; half++) begin
      int set = sid_set(half, smac, vid, mac);
      for (int way = 0; way < 2; way++) begin
        sid_entry_t e = sid_table[half*1024+set*2+way];
        if (e.valid && e.smac == smac && e.vid == vid && e.mac == mac) begin
          handle = e.handle;
          return 1'b1;
        end
      end
    end
    handle = '0;
    return 1'b0;
  endfunction

  // Parse a header the way the parser section describes it
  function automatic bit [WTS_PH_W-1:0] model_parse(frame_t f);
    bit [WTS_PH_W-1:0] ph = '0;
    int port = f.stream / 2;
    int pos = 12;
    int tags = 0;
    bit [15:0] outer_tpid;
    bit [15:0] outer_tci;
    bit cls = 0;
    bit rtag = 0;
    bit [15:0] etype;
    bit [11:0] vid = port_pvid(port);
    bit [2:0] pcp = port_pcp(port);
    bit dei = 0;
    bit prio_tagged = 0;
    bit [47:0] da;
    bit [47:0] sa;
    bit [9:0] handle;
    bit hit;
    for (int i = 0; i < 6; i++) begin
      da = {da[39:0], f.b[i]};
      sa = {sa[39:0], f.b[6+i]};
    end
    while (tags < 2 && is_vlan_tpid(
        be16(f.b, pos)
    )) begin
      if (tags == 0) begin
        outer_tpid = be16(f.b, pos);
        outer_tci  = be16(f.b, pos + 2);
      end
      tags++;
      pos += 4;
    end
    ph[WTS_PH_DROP_LSB] = (tags == 2) && is_vlan_tpid(be16(f.b, pos));
    if (tags > 0 && outer_tpid == (csr_port_stag[port] ? 16'h88A8 : 16'h8100)) begin
      cls = 1;
      pcp = outer_tci[15:13];
      dei = outer_tci[12];
      if (outer_tci[11:0] == 0) prio_tagged = 1;
      else vid = outer_tci[11:0];
    end
    etype = be16(f.b, pos);
    if (etype == csr_rtag_etype) begin
      rtag = 1;
      ph[WTS_PH_RTAG_SEQ_LSB+:16] = be16(f.b, pos + 4);
      pos += 6;
      etype = be16(f.b, pos);
    end
    ph[WTS_PH_STREAM_LSB+:5] = f.stream;
    ph[WTS_PH_TAG_LSB+:4] = f.tag;
    ph[WTS_PH_TS_LSB+:112] = f.ts;
    ph[WTS_PH_RESID_LSB+:64] = f.resid;
    ph[WTS_PH_DA_LSB+:48] = da;
    ph[WTS_PH_SA_LSB+:48] = sa;
    ph[WTS_PH_VID_LSB+:12] = vid;
    ph[WTS_PH_PCP_LSB+:3] = pcp;
    ph[WTS_PH_DEI_LSB] = dei;
    ph[WTS_PH_CLS_TAG_LSB] = cls;
    ph[WTS_PH_PRIO_TAGGED_LSB] = prio_tagged;
    ph[WTS_PH_NUM_TAGS_LSB+:2] = tags;
    ph[WTS_PH_RTAG_LSB] = rtag;
    ph[WTS_PH_ETYPE_LSB+:16] = etype;
    if (etype == 16'h88F7) begin
      int ptp = pos + 2;
      ph[WTS_PH_PTP_LSB] = 1;
      ph[WTS_PH_PTP_EVENT_LSB] = f.b[ptp][3:0] < 4;
      ph[WTS_PH_PTP_MSGTYPE_LSB+:4] = f.b[ptp][3:0];
      ph[WTS_PH_PTP_DOMAIN_LSB+:8] = f.b[ptp+4];
      ph[WTS_PH_PTP_FLAGS_LSB+:16] = be16(f.b, ptp + 6);
      ph[WTS_PH_PTP_SEQ_LSB+:16] = be16(f.b, ptp + 30);
      ph[WTS_PH_PTP_OFFSET_LSB+:6] = ptp;
    end
    ph[WTS_PH_LINK_LOCAL_LSB] = da[47:4] == 44'h0180C200000;
    hit = sid_find(0, vid, da, handle);
    if (!hit) hit = sid_find(1, vid, sa, handle);
    ph[WTS_PH_SID_HIT_LSB] = hit;
    ph[WTS_PH_HANDLE_LSB+:10] = handle;
    return ph;
  endfunction

  // Header token: expected parse, filter and decision records
  task automatic model_header(frame_t f, longint unsigned at);
    bit [WTS_PH_W-1:0] ph = model_parse(f);
    bit [WTS_FR_W-1:0] fr = fdb_standin(ph);
    bit [WTS_SF_W-1:0] sf = '0;
    bit [WTS_DEC_W-1:0] dec = '0;
    bit [WTS_FI_W-1:0] fi = '0;
    bit hit = ph[WTS_PH_SID_HIT_LSB];
    int h = ph[WTS_PH_HANDLE_LSB+:10];
    int port = f.stream / 2;
    bit [2:0] pcp = ph[WTS_PH_PCP_LSB+:3];
    bit applies = hit && filters[h].valid && filters[h].pmask[pcp];
    bit is_blocked = applies && blocked[h];
    gen_t g = hit ? gens[h] : '{default: 0};
    bit [11:0] dest;
    bit drop = 1;
    bit [4:0] reason = WTS_DROP_NONE;
    bit generate_seq;
    bit rtag = ph[WTS_PH_RTAG_LSB];
    if (hit) sid_hits++;
    exp_ph.push_back('{at + 6, RECORD_W'(ph)});

    sf[WTS_SF_PASS_LSB] = !is_blocked;
    sf[WTS_SF_REASON_LSB+:5] = is_blocked ? WTS_DROP_PSFP_BLOCKED : WTS_DROP_NONE;
    exp_sf.push_back('{at + 10, RECORD_W'(sf)});
    contexts[f.stream] = '{
        applies,
        !is_blocked,
        filters[h].block_en,
        10'(h),
        filters[h].max_sdu,
        applies && filters[h].meter_en
    };

    dest = (g.split != 0) ? (g.split & ~(12'd1 << port)) : fr[WTS_FR_DEST_LSB+:12];
    if (ph[WTS_PH_DROP_LSB]) reason = WTS_DROP_PARSE;
    else if (fr[WTS_FR_DROP_LSB] && fr[WTS_FR_REASON_LSB+:5] != WTS_DROP_NO_DEST)
      reason = fr[WTS_FR_REASON_LSB+:5];
    else if (is_blocked) reason = WTS_DROP_PSFP_BLOCKED;
    else if (dest == 0) reason = WTS_DROP_NO_DEST;
    else drop = 0;
    if (drop) dest = 0;
    generate_seq = g.gen_en && !rtag && !drop;
    rcv_contexts[f.stream] = '{
        hit && g.rcv_en,
        g.rcv_index,
        rtag,
        ph[WTS_PH_RTAG_SEQ_LSB+:16],
        drop
    };

    fi[WTS_FI_VID_LSB+:12] = ph[WTS_PH_VID_LSB+:12];
    fi[WTS_FI_PCP_LSB+:3] = pcp;
    fi[WTS_FI_DEI_LSB] = ph[WTS_PH_DEI_LSB];
    fi[WTS_FI_CLS_TAG_LSB] = ph[WTS_PH_CLS_TAG_LSB];
    fi[WTS_FI_NUM_TAGS_LSB+:2] = ph[WTS_PH_NUM_TAGS_LSB+:2];
    fi[WTS_FI_RTAG_LSB] = rtag;
    fi[WTS_FI_RTAG_SEQ_LSB+:16] = generate_seq ? g.seq : ph[WTS_PH_RTAG_SEQ_LSB+:16];
    fi[WTS_FI_PTP_EVENT_LSB] = ph[WTS_PH_PTP_EVENT_LSB];
    fi[WTS_FI_PTP_OFFSET_LSB+:6] = ph[WTS_PH_PTP_OFFSET_LSB+:6];
    fi[WTS_FI_PTP_MSGTYPE_LSB+:4] = ph[WTS_PH_PTP_MSGTYPE_LSB+:4];
    fi[WTS_FI_PTP_DOMAIN_LSB+:8] = ph[WTS_PH_PTP_DOMAIN_LSB+:8];
    fi[WTS_FI_PTP_SEQ_LSB+:16] = ph[WTS_PH_PTP_SEQ_LSB+:16];
    fi[WTS_FI_TS_LSB+:80] = f.ts[79:0];
    fi[WTS_FI_RESID_LSB+:64] = f.resid;
    fi[WTS_FI_HANDLE_VALID_LSB] = hit;
    fi[WTS_FI_HANDLE_LSB+:10] = h;

    dec[WTS_DEC_STREAM_LSB+:5] = f.stream;
    dec[WTS_DEC_TAG_LSB+:4] = f.tag;
    dec[WTS_DEC_DROP_LSB] = drop;
    dec[WTS_DEC_REASON_LSB+:5] = reason;
    dec[WTS_DEC_DEST_LSB+:12] = dest;
    dec[WTS_DEC_PRIO_LSB+:3] = pcp;
    dec[WTS_DEC_CT_OK_LSB] = (f.stream % 2 == 0) && !g.rcv_en;
    dec[WTS_DEC_UNTAG_LSB+:12] = fr[WTS_FR_UNTAG_LSB+:12] & dest;
    dec[WTS_DEC_RTAG_STRIP_LSB+:12] = rtag ? (g.strip & dest) : 12'd0;
    dec[WTS_DEC_RTAG_INSERT_LSB+:12] = generate_seq ? dest : 12'd0;
    dec[WTS_DEC_FI_LSB+:WTS_FI_W] = fi;
    exp_dec.push_back('{at + 14, RECORD_W'(dec)});
    if (generate_seq) begin
      exp_frer_stat.push_back(WTS_FRERS_HANDLE_W'(h));
      gens[h].seq = g.seq + 1;
    end
  endtask

  function automatic int rcv_saturate(int value);
    return value > 32767 ? 32767 : value < -32768 ? -32768 : value;
  endfunction

  // Latent error tests and resets of one function that fall due by now, in
  // time order, the test first when both fall in one microsecond
  function automatic void rcv_latent(int i, longint now);
    rcv_t   r = rcvs[i];
    longint reset_us = longint'(r.reset_period) * RCV_RESET_UNIT;
    if (!r.en || !r.latent_en) return;
    forever begin
      bit test_due = r.period != 0 && r.test_time + r.period <= now;
      bit reset_due = reset_us != 0 && r.reset_time + reset_us <= now;
      if (test_due && (!reset_due || r.test_time + r.period <= r.reset_time + reset_us)) begin
        r.test_time += r.period;
        if (r.diff > r.limit || -r.diff > r.limit) exp_latent[i].push_back(r.test_time);
      end else if (reset_due) begin
        r.reset_time += reset_us;
        r.diff = 0;
        exp_latent_reset[i].push_back(r.reset_time);
      end else begin
        break;
      end
    end
    rcvs[i] = r;
  endfunction

  // Note frames that share the microsecond of a latent test or reset, or come one before it
  function automatic void rcv_latent_edges(int i, longint now);
    rcv_t   r = rcvs[i];
    longint reset_us = longint'(r.reset_period) * RCV_RESET_UNIT;
    if (!r.en || !r.latent_en) return;
    if (r.period != 0 && now == r.test_time + r.period) frames_at_test++;
    if (r.period != 0 && now + 1 == r.test_time + r.period) frames_before_test++;
    if (reset_us != 0 && now == r.reset_time + reset_us) frames_at_reset++;
    if (reset_us != 0 && now + 1 == r.reset_time + reset_us) frames_before_reset++;
  endfunction

  // A latent error seen at the output, matched to the oldest one expected
  task automatic rcv_latent_seen(int i);
    longint now = cycle / CYCLES_PER_US;
    rcv_latent(i, now);
    latent_function_events[i]++;
    if (exp_latent[i].size() == 0) begin
      check(0, $sformatf("recovery %0d: latent error at %0d us not expected", i, now));
    end else begin
      longint due = exp_latent[i].pop_front();
      check(now >= due && now <= due + LATENT_LAG_US, $sformatf(
            "recovery %0d: latent error of the test at %0d us seen at %0d us", i, due, now));
    end
  endtask

  // A latent error reset seen at the output, matched to the oldest one expected
  task automatic rcv_latent_reset_seen(int i);
    longint now = cycle / CYCLES_PER_US;
    rcv_latent(i, now);
    latent_reset_function_events[i]++;
    if (exp_latent_reset[i].size() == 0) begin
      check(0, $sformatf("recovery %0d: latent reset at %0d us not expected", i, now));
    end else begin
      longint due = exp_latent_reset[i].pop_front();
      check(now >= due && now <= due + LATENT_LAG_US, $sformatf(
            "recovery %0d: latent reset due at %0d us seen at %0d us", i, due, now));
    end
  endtask

  // One recovery step, vector or match, with the reset timer
  function automatic bit rcv_step(int index, bit rtag, bit [15:0] seq, longint now);
    rcv_t r = rcvs[index];
    bit pass = 1;
    bit ooo = 0;
    int lost = 0;
    bit [3:0] kind;
    bit [31:0] window = (r.hist_len >= 32) ? 32'hFFFF_FFFF : (32'd1 << r.hist_len) - 1;
    bit [15:0] delta = seq - r.seq;
    bit [15:0] back = r.seq - seq;
    if (!r.take_any && r.timeout != 0 && now - r.pass_time >= r.timeout) begin
      exp_rcv[index].push_back(WTS_FRER_RESET);
      r.take_any = 1;
      r.history  = 0;
    end
    if (!rtag) begin
      pass = r.take_no_seq;
      kind = WTS_FRER_TAGLESS;
    end else if (r.take_any) begin
      r.take_any = 0;
      r.seq = seq;
      r.history = window;
      kind = WTS_FRER_PASSED;
    end else if (r.match) begin
      pass = (delta != 0);
      kind = pass ? WTS_FRER_PASSED : WTS_FRER_DISCARDED;
      ooo  = pass && delta != 1;
      if (pass) r.seq = seq;
    end else if (delta != 0 && delta < 16'h8000 && delta < r.hist_len) begin
      for (int i = 0; i < r.hist_len; i++) if (i + delta >= r.hist_len && !r.history[i]) lost++;
      r.history = ((r.history << delta) | 32'd1) & window;
      r.seq = seq;
      kind = WTS_FRER_PASSED;
      ooo = delta != 1;
    end else if (back < r.hist_len) begin
      pass = !r.history[back];
      kind = pass ? WTS_FRER_PASSED : WTS_FRER_DISCARDED;
      ooo = pass;
      r.history[back] = 1;
    end else begin
      pass = 0;
      kind = WTS_FRER_ROGUE;
    end
    if (rtag && pass) begin
      r.pass_time = now;
      r.diff = rcv_saturate(r.diff + int'(r.paths) - 1);
    end else if (rtag && kind == WTS_FRER_DISCARDED) begin
      r.diff = rcv_saturate(r.diff - 1);
    end
    exp_rcv[index].push_back(kind);
    if (ooo) exp_rcv[index].push_back(WTS_FRER_OUT_OF_ORDER);
    repeat (lost) exp_rcv[index].push_back(WTS_FRER_LOST);
    rcvs[index] = r;
    return pass;
  endfunction

  // End token: expected end records, statistics and interrupt
  task automatic model_end(frame_t f, bit [WTS_END_W-1:0] token, longint unsigned at);
    context_t c = contexts[f.stream];
    bit rx_error = f.fcs || f.oversize || f.macerr || f.overflow;
    bit oversize = c.max_sdu != 0 && f.len > c.max_sdu;
    bit sdu_drop = c.applies && !rx_error && oversize;
    bit filter_pass = !c.applies || (c.pass && !sdu_drop);
    // Meters keep their cleared entry here, without tokens, so every metered frame is red
    bit meter_drop = c.metered && filter_pass && !rx_error;
    bit good = filter_pass && !meter_drop;
    bit [4:0] reason = good ? WTS_DROP_NONE : meter_drop ? WTS_DROP_PSFP_METER :
        sdu_drop ? WTS_DROP_PSFP_SDU : WTS_DROP_PSFP_BLOCKED;
    bit [WTS_END_W-1:0] psfp_rec = token;
    bit [WTS_END_W-1:0] frer_rec = token;
    exp_prs_end.push_back('{at + 6, RECORD_W'(token)});
    psfp_rec[WTS_END_GOOD_LSB] = good;
    psfp_rec[WTS_END_REASON_LSB+:5] = reason;
    exp_psfp_end.push_back('{at + 10, RECORD_W'(psfp_rec)});
    frer_rec[WTS_END_GOOD_LSB] = good && !rx_error;
    frer_rec[WTS_END_REASON_LSB+:5] = rx_error ? WTS_DROP_RX_ERROR : reason;
    if (frer_rec[WTS_END_GOOD_LSB]) begin
      rcv_context_t rc = rcv_contexts[f.stream];
      if (rc.applies && !rc.drop && rcvs[rc.index].en) begin
        rcv_latent_edges(rc.index, (at + 12) / CYCLES_PER_US);
        rcv_latent(rc.index, (at + 12) / CYCLES_PER_US);
      end
      if (rc.applies && !rc.drop && rcvs[rc.index].en && !rcv_step(
              rc.index, rc.rtag, rc.seq, (at + 12) / CYCLES_PER_US
          )) begin
        frer_rec[WTS_END_GOOD_LSB] = 0;
        frer_rec[WTS_END_REASON_LSB+:5] = WTS_DROP_FRER_DISCARD;
      end
    end
    exp_frer_end.push_back('{at + 14, RECORD_W'(frer_rec)});
    if (c.applies) begin
      bit [WTS_PSFPS_W-1:0] st = '0;
      st[WTS_PSFPS_FILTER_LSB+:10] = c.handle;
      st[WTS_PSFPS_MATCH_LSB] = 1;
      st[WTS_PSFPS_PASS_LSB] = good && !rx_error;
      st[WTS_PSFPS_SDU_DROP_LSB] = sdu_drop;
      st[WTS_PSFPS_METER_DROP_LSB] = meter_drop;
      exp_psfp_stat.push_back(st);
    end
    if (sdu_drop && c.block_en) begin
      if (!blocked[c.handle]) exp_irq.push_back('{at + 10, RECORD_W'(c.handle)});
      blocked[c.handle] = 1;
    end
  endtask

  // Compare one output against its queue
  task automatic expect_at(ref expect_t q[$], input bit valid, input bit [RECORD_W-1:0] value,
                           input string name);
    if (valid) begin
      if (q.size() == 0) check(0, $sformatf("%s: unexpected record %h", name, value));
      else begin
        expect_t e = q.pop_front();
        check(e.at == cycle, $sformatf("%s: record at %0d, expected at %0d", name, cycle, e.at));
        check(e.value == value, $sformatf("%s: got %h expected %h", name, value, e.value));
      end
    end else if (q.size() != 0 && q[0].at <= cycle) begin
      check(0, $sformatf("%s: record expected at %0d missing", name, q[0].at));
      void'(q.pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      expect_at(exp_ph, prs_ph_valid, RECORD_W'(prs_ph), "prs_ph");
      expect_at(exp_prs_end, prs_end_valid, RECORD_W'(prs_end), "prs_end");
      expect_at(exp_sf, psfp_sf_valid, RECORD_W'(psfp_sf), "psfp_sf");
      expect_at(exp_psfp_end, psfp_end_valid, RECORD_W'(psfp_end), "psfp_end");
      expect_at(exp_dec, frer_dec_valid, RECORD_W'(frer_dec), "frer_dec");
      expect_at(exp_frer_end, frer_end_valid, RECORD_W'(frer_end), "frer_end");
      expect_at(exp_irq, psfp_irq_blocked, RECORD_W'(psfp_stat[WTS_PSFPS_FILTER_LSB+:10]),
                "psfp_irq_blocked");
      if (psfp_stat_valid) begin
        if (exp_psfp_stat.size() == 0) check(0, "psfp_stat: unexpected event");
        else check(exp_psfp_stat.pop_front() == psfp_stat, "psfp_stat: wrong event");
      end
      // Expand a recovery record in the order of its counters
      if (frer_stat_valid && frer_stat[WTS_FRERS_RCV_LSB]) begin
        logic [7:0] rcv_index;
        logic [3:0] rcv_kind;
        rcv_index = frer_stat[WTS_FRERS_INDEX_LSB+:8];
        rcv_kind = frer_stat[WTS_FRERS_KIND_LSB+:4];
        if (frer_stat[WTS_FRERS_RESET_LSB]) got_rcv[rcv_index].push_back(WTS_FRER_RESET);
        if (rcv_kind != WTS_FRER_GEN_FRAME) got_rcv[rcv_index].push_back(rcv_kind);
        if (frer_stat[WTS_FRERS_OOO_LSB]) got_rcv[rcv_index].push_back(WTS_FRER_OUT_OF_ORDER);
        for (int lost = 0; lost < int'(frer_stat[WTS_FRERS_LOST_LSB+:WTS_FRERS_LOST_W]); lost++) begin
          got_rcv[rcv_index].push_back(WTS_FRER_LOST);
        end
        if (frer_stat[WTS_FRERS_LATENT_LSB]) begin
          latent_events++;
          rcv_latent_seen(rcv_index);
        end
        if (frer_stat[WTS_FRERS_LATENT_RESET_LSB]) begin
          latent_reset_events++;
          rcv_latent_reset_seen(rcv_index);
        end
        check(frer_stat[WTS_FRERS_INDEX_LSB+:WTS_FRERS_INDEX_W] < NUM_RECOVERY,
              "frer_stat: recovery index in range");
      end
      if (frer_stat_valid && frer_stat[WTS_FRERS_GEN_LSB]) begin
        if (exp_frer_stat.size() == 0) check(0, "frer_stat: unexpected event");
        else check(exp_frer_stat.pop_front() ==
                   frer_stat[WTS_FRERS_HANDLE_LSB+:WTS_FRERS_HANDLE_W], "frer_stat: wrong event");
      end
      if (frer_irq_latent) latent_irqs++;
    end
  end

  // Token driver: one header in the first cycle of a slot, one end in the second
  frame_t pending[$];
  frame_t open_frames[$];
  bit stream_open[NUM_STREAMS];
  bit [3:0] stream_tag[NUM_STREAMS];
  int header_load = 100;
  int end_load = 100;
  bit [111:0] time_stamp;

  function automatic bit [WTS_END_W-1:0] end_token(frame_t f);
    bit [WTS_END_W-1:0] t = '0;
    t[WTS_END_STREAM_LSB+:5] = f.stream;
    t[WTS_END_TAG_LSB+:4] = f.tag;
    t[WTS_END_LEN_LSB+:11] = f.len;
    t[WTS_END_FCS_LSB] = f.fcs;
    t[WTS_END_OVERSIZE_LSB] = f.oversize;
    t[WTS_END_MACERR_LSB] = f.macerr;
    t[WTS_END_OVERFLOW_LSB] = f.overflow;
    return t;
  endfunction

  // Leave the management slot of every period without a header, as the
  // receive arbiter does
  int slot_number;

  always @(negedge clk) begin
    rx_hdr_valid <= 1'b0;
    rx_end_valid <= 1'b0;
    if (rst_n && rx_slot_first) slot_number++;
    if (rst_n && prs_init_done) begin
      if (rx_slot_first) begin
        if (slot_number % WTS_MGMT_SLOT_PERIOD == 0) begin
          // management slot
        end else if (pending.size() != 0 && !stream_open[pending[0].stream] && $urandom_range(
                99
            ) < header_load) begin
          automatic frame_t f = pending.pop_front();
          automatic bit [WTS_HDR_W-1:0] h = '0;
          f.tag = stream_tag[f.stream];
          stream_tag[f.stream] = stream_tag[f.stream] + 1;
          time_stamp = time_stamp + 112'h3_8000_0000;
          f.ts = time_stamp;
          f.resid = {$urandom, $urandom};
          for (int i = 0; i < 64; i++) h[8*i+:8] = f.b[i];
          h[WTS_HDR_STREAM_LSB+:5] = f.stream;
          h[WTS_HDR_TAG_LSB+:4] = f.tag;
          h[WTS_HDR_TS_LSB+:112] = f.ts;
          h[WTS_HDR_RESID_LSB+:64] = f.resid;
          rx_hdr <= h;
          rx_hdr_valid <= 1'b1;
          stream_open[f.stream] = 1;
          open_frames.push_back(f);
          model_header(f, cycle);
        end
      end else if (open_frames.size() != 0 && $urandom_range(99) < end_load) begin
        automatic int pick = (open_frames.size() > 1 && $urandom_range(1)) ? 1 : 0;
        automatic frame_t f = open_frames[pick];
        automatic bit [WTS_END_W-1:0] t = end_token(f);
        open_frames.delete(pick);
        stream_open[f.stream] = 0;
        rx_end <= t;
        rx_end_valid <= 1'b1;
        model_end(f, t, cycle);
      end
    end
  end

  task automatic drain();
    int guard = 0;
    while ((pending.size() != 0 || open_frames.size() != 0) && guard < 400000) begin
      @(negedge clk);
      guard++;
    end
    repeat (24) @(negedge clk);
    check(pending.size() == 0 && open_frames.size() == 0, "traffic drained");
    check(exp_ph.size() == 0 && exp_dec.size() == 0 && exp_frer_end.size() == 0,
          "all records seen");
    check(exp_psfp_stat.size() == 0 && exp_frer_stat.size() == 0 && exp_irq.size() == 0,
          "all events seen");
  endtask

  // Table and register bus
  task automatic tbl_op(input bit [3:0] id, input bit [3:0] op, input int index,
                        input bit [127:0] wdata, output bit [127:0] rdata, output bit [3:0] status);
    int waited = 0;
    @(negedge clk);
    csr_tbl_valid <= 1'b1;
    csr_tbl_id <= id;
    csr_tbl_op <= op;
    csr_tbl_index <= index[15:0];
    csr_tbl_wdata <= wdata;
    @(negedge clk);
    csr_tbl_valid <= 1'b0;
    while (!(prs_tbl_ack || psfp_tbl_ack || frer_tbl_ack) && waited < ACK_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < ACK_TIMEOUT, $sformatf("table %0d op %0d index %0d answered", id, op, index));
    // Stop at the first unanswered request, because every later one would
    // wait out its own time-out too
    if (waited >= ACK_TIMEOUT) $fatal(1, "table request never answered, stopping");
    check((prs_tbl_ack + psfp_tbl_ack + frer_tbl_ack) == 1, "one table owner answers");
    rdata  = prs_tbl_ack ? prs_tbl_rdata : psfp_tbl_ack ? psfp_tbl_rdata : frer_tbl_rdata;
    status = prs_tbl_ack ? prs_tbl_status : psfp_tbl_ack ? psfp_tbl_status : frer_tbl_status;
  endtask

  task automatic tbl_write(input bit [3:0] id, input int index, input bit [127:0] wdata);
    bit [127:0] rdata;
    bit [  3:0] status;
    tbl_op(id, WTS_TBL_OP_WRITE, index, wdata, rdata, status);
    check(status == WTS_TBL_OK, $sformatf("write table %0d index %0d status %0d", id, index, status
          ));
  endtask

  task automatic tbl_read(input bit [3:0] id, input int index, output bit [127:0] rdata);
    bit [3:0] status;
    tbl_op(id, WTS_TBL_OP_READ, index, '0, rdata, status);
    check(status == WTS_TBL_OK, $sformatf("read table %0d index %0d status %0d", id, index, status
          ));
  endtask

  task automatic tbl_status(input bit [3:0] id, input bit [3:0] op, input int index,
                            input bit [3:0] expected);
    bit [127:0] rdata;
    bit [  3:0] status;
    tbl_op(id, op, index, '0, rdata, status);
    check(status == expected, $sformatf(
          "table %0d op %0d index %0d status %0d, expected %0d", id, op, index, status, expected));
  endtask

  task automatic reg_access(input int unit, input bit write, input bit [19:0] addr);
    int waited = 0;
    @(negedge clk);
    csr_reg_valid <= 1'b1;
    csr_reg_write <= write;
    csr_reg_addr  <= addr;
    csr_reg_sel   <= WTS_REG_UNITS'(1) << unit;
    @(negedge clk);
    csr_reg_valid <= 1'b0;
    while (!(psfp_reg_ack || frer_reg_ack) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(
        unit == WTS_REG_SEL_PSFP ? psfp_reg_ack && psfp_reg_err && !frer_reg_ack :
          frer_reg_ack && frer_reg_err && !psfp_reg_ack,
        $sformatf("unit %0d address %h answers SLVERR", unit, addr));
  endtask

  // Model-side table writes
  task automatic sid_install(int index, sid_entry_t e);
    tbl_write(WTS_TBL_SID, index, sid_data(e));
    sid_table[index] = e;
  endtask

  task automatic filter_install(int index, filter_t f, bit latch);
    tbl_write(WTS_TBL_FILTER, index, filter_data(f, latch));
    filters[index] = f;
    blocked[index] = latch;
  endtask

  task automatic gen_install(int index, gen_t g);
    tbl_write(WTS_TBL_GEN, index, gen_data(g));
    gens[index] = g;
  endtask

  // Frame builders
  function automatic frame_t base_frame(int stream, bit [47:0] da, bit [47:0] sa, int len);
    frame_t f;
    f.stream = stream;
    f.len = len;
    f.fcs = 0;
    f.oversize = 0;
    f.macerr = 0;
    f.overflow = 0;
    f.tag = 0;
    f.ts = 0;
    f.resid = 0;
    for (int i = 0; i < 64; i++) f.b[i] = 8'($urandom);
    for (int i = 0; i < 6; i++) begin
      f.b[i]   = da[47-8*i-:8];
      f.b[6+i] = sa[47-8*i-:8];
    end
    return f;
  endfunction

  // Write tags, an optional R-TAG and the EtherType from byte 12 on, returns the next offset
  function automatic int put_tags(ref frame_t f, input bit [15:0] tpid[$], input bit [15:0] tci[$],
                                  input bit rtag, input bit [15:0] rtag_seq,
                                  input bit [15:0] etype);
    int pos = 12;
    foreach (tpid[i]) begin
      {f.b[pos], f.b[pos+1]}   = tpid[i];
      {f.b[pos+2], f.b[pos+3]} = tci[i];
      pos += 4;
    end
    if (rtag) begin
      {f.b[pos], f.b[pos+1]}   = csr_rtag_etype;
      {f.b[pos+2], f.b[pos+3]} = 16'h0000;
      {f.b[pos+4], f.b[pos+5]} = rtag_seq;
      pos += 6;
    end
    {f.b[pos], f.b[pos+1]} = etype;
    return pos + 2;
  endfunction

  function automatic bit [47:0] random_mac();
    return {$urandom, 16'($urandom)} & ~48'h0100_0000_0000;
  endfunction

  // Random layout for the parse test
  function automatic frame_t random_layout_frame();
    int stream = $urandom_range(NUM_STREAMS - 1);
    bit [47:0] da = random_mac();
    int kind = $urandom_range(9);
    bit [15:0] tpid[$];
    bit [15:0] tci[$];
    int tags = $urandom_range(9) == 0 ? 3 : $urandom_range(2);
    bit rtag = $urandom_range(2) == 0;
    bit [15:0] etype;
    frame_t f;
    int pos;
    if (kind < 2) da = {44'h0180C200000, 4'($urandom)};
    else if (kind == 2) da = {40'h0180C20000, 8'($urandom_range(255, 16))};
    else if (kind == 3) da = 48'hFFFF_FFFF_FFFF;
    f = base_frame(stream, da, random_mac(), $urandom_range(1500, 60));
    for (int i = 0; i < tags; i++) begin
      bit [15:0] value = 16'($urandom);
      if ($urandom_range(3) == 0) value[11:0] = 0;
      else if ($urandom_range(7) == 0) value[11:0] = 12'hFFF;
      tpid.push_back($urandom_range(1) ? 16'h8100 : 16'h88A8);
      tci.push_back(value);
    end
    case ($urandom_range(
        4
    ))
      0: etype = 16'h0800;
      1: etype = 16'($urandom);
      default: etype = 16'h88F7;
    endcase
    pos = put_tags(f, tpid, tci, rtag, 16'($urandom), etype);
    return f;
  endfunction

  function automatic frame_t tagged_frame(int stream, bit [47:0] da, bit [47:0] sa, bit has_tag,
                                          bit stag, bit [11:0] vid, bit [2:0] pcp, bit rtag,
                                          bit [15:0] rtag_seq, int len);
    frame_t f = base_frame(stream, da, sa, len);
    bit [15:0] tpid[$];
    bit [15:0] tci[$];
    int pos;
    if (has_tag) begin
      tpid.push_back(stag ? 16'h88A8 : 16'h8100);
      tci.push_back({pcp, 1'b0, vid});
    end
    pos = put_tags(f, tpid, tci, rtag, rtag_seq, 16'h0800);
    return f;
  endfunction

  task automatic random_port_config();
    for (int p = 0; p < NUM_PORTS; p++) begin
      csr_port_stag[p] = $urandom_range(1);
      csr_port_pvid[p*12+:12] = $urandom_range(4094, 1);
      csr_port_default_pcp[p*3+:3] = $urandom_range(7);
    end
  endtask

  // Every tag layout on both port tag types
  task automatic test_parse();
    bit [15:0] tpids[2] = '{16'h8100, 16'h88A8};
    $display("parse: directed layouts");
    random_port_config();
    for (int stag = 0; stag < 2; stag++) begin
      csr_port_stag = {NUM_PORTS{stag[0]}};
      for (int tags = 0; tags <= 3; tags++) begin
        for (int combo = 0; combo < (1 << tags); combo++) begin
          for (int rtag = 0; rtag < 2; rtag++) begin
            for (int ptp = 0; ptp < 3; ptp++) begin
              frame_t f = base_frame(
                  $urandom_range(NUM_STREAMS - 1), random_mac(), random_mac(), 100
              );
              bit [15:0] tpid[$];
              bit [15:0] tci[$];
              int pos;
              for (int i = 0; i < tags; i++) begin
                tpid.push_back(tpids[(combo>>i)&1]);
                tci.push_back(i == 0 && ptp == 2 ? 16'hA000 : 16'($urandom));
              end
              pos = put_tags(f, tpid, tci, rtag[0], 16'($urandom), ptp != 0 ? 16'h88F7 : 16'h86DD);
              pending.push_back(f);
            end
          end
        end
      end
      drain();
    end

    $display("parse: PTP message types");
    for (int msg = 0; msg < 16; msg++) begin
      frame_t f = base_frame(2 * $urandom_range(NUM_PORTS - 1), 48'h0180C200000E, random_mac(), 90);
      bit [15:0] tpid[$];
      bit [15:0] tci[$];
      int pos = put_tags(f, tpid, tci, 0, 0, 16'h88F7);
      f.b[pos] = {4'($urandom), 4'(msg)};
      pending.push_back(f);
    end
    drain();

    $display("parse: random layouts, interleaved ends");
    random_port_config();
    header_load = 70;
    end_load = 60;
    repeat (800) pending.push_back(random_layout_frame());
    drain();

    $display("parse: R-TAG EtherType from the register");
    csr_rtag_etype = 16'($urandom);
    repeat (300) pending.push_back(random_layout_frame());
    drain();
    csr_rtag_etype = WTS_RTAG_ETYPE_DEFAULT;
    header_load = 100;
    end_load = 100;
  endtask

  // Cuckoo placement of random streams by the published hashes
  typedef struct {
    bit smac;
    bit [47:0] mac;
    bit [11:0] vid;
    bit [9:0] handle;
  } stream_key_t;

  stream_key_t keys[$];
  int placed[2048];

  function automatic bit cuckoo_place(int key_index);
    int current = key_index;
    for (int kick = 0; kick < 2000; kick++) begin
      stream_key_t k = keys[current];
      int victim_slot;
      int victim;
      for (int half = 0; half < 2; half++) begin
        int base = half * 1024 + sid_set(half, k.smac, k.vid, k.mac) * 2;
        for (int way = 0; way < 2; way++) begin
          if (placed[base+way] < 0) begin
            placed[base+way] = current;
            return 1;
          end
        end
      end
      victim_slot = $urandom_range(1) * 1024 + sid_set(0, k.smac, k.vid, k.mac) * 2 +
          $urandom_range(1);
      if (victim_slot >= 1024)
        victim_slot = 1024 + sid_set(1, k.smac, k.vid, k.mac) * 2 + (victim_slot % 2);
      victim = placed[victim_slot];
      placed[victim_slot] = current;
      current = victim;
    end
    return 0;
  endfunction

  task automatic test_sid();
    int failures = 0;
    bit [127:0] rdata;
    int order[$];
    $display("sid: published hash values");
    check(sid_set(0, 0, 12'h001, 48'h0180_C200_000E) == 348, "half 0 hash of the first example");
    check(sid_set(1, 0, 12'h001, 48'h0180_C200_000E) == 332, "half 1 hash of the first example");
    check(sid_set(0, 1, 12'h064, 48'h0200_0000_0001) == 133, "half 0 hash of the second example");
    check(sid_set(1, 1, 12'h064, 48'h0200_0000_0001) == 100, "half 1 hash of the second example");

    $display("sid: cuckoo placement of 1024 random streams");
    random_port_config();
    csr_port_stag = '0;
    for (int i = 0; i < 2048; i++) placed[i] = -1;
    keys.delete();
    for (int i = 0; i < 1024; i++) begin
      stream_key_t k;
      k.smac = $urandom_range(1);
      k.mac = random_mac();
      k.vid = $urandom_range(4094, 1);
      k.handle = 10'(i);
      keys.push_back(k);
      if (!cuckoo_place(i)) failures++;
    end
    check(failures == 0, $sformatf("every stream placed (%0d failed)", failures));

    $display("sid: install by table writes");
    for (int slot = 0; slot < 2048; slot++) begin
      if (placed[slot] >= 0) begin
        stream_key_t k = keys[placed[slot]];
        sid_install(slot, '{1, k.smac, k.mac, k.vid, k.handle});
      end
    end

    $display("sid: read back all 2048 entries");
    for (int slot = 0; slot < 2048; slot++) begin
      tbl_read(WTS_TBL_SID, slot, rdata);
      check(rdata == sid_data(sid_table[slot]), $sformatf("sid entry %0d reads back", slot));
    end
    tbl_status(WTS_TBL_SID, WTS_TBL_OP_READ, 2048, WTS_TBL_BAD_INDEX);
    tbl_status(WTS_TBL_SID, WTS_TBL_OP_INSERT, 5, WTS_TBL_BAD_OP);

    $display("sid: line-rate lookups of every stream");
    sid_hits = 0;
    for (int i = 0; i < 1024; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      stream_key_t k = keys[order[i]];
      int stream = 2 * $urandom_range(NUM_PORTS - 1) + $urandom_range(1);
      bit [47:0] other = random_mac();
      if (k.smac)
        pending.push_back(tagged_frame(stream, other, k.mac, 1, 0, k.vid, 3'($urandom), 0, 0, 80));
      else
        pending.push_back(tagged_frame(stream, k.mac, other, 1, 0, k.vid, 3'($urandom), 0, 0, 80));
    end
    repeat (200) begin
      pending.push_back(tagged_frame(
                        $urandom_range(
                            NUM_STREAMS - 1
                        ),
                        random_mac(),
                        random_mac(),
                        1,
                        0,
                        $urandom_range(
                            4094, 1
                        ),
                        0,
                        0,
                        0,
                        80
                        ));
    end
    drain();
    check(sid_hits == 1024, $sformatf("1024 streams found (%0d)", sid_hits));

    $display("sid: untagged frames take the port VID, null before source MAC");
    begin
      stream_key_t a = keys[0];
      stream_key_t b = keys[1];
      int port = 3;
      csr_port_pvid[port*12+:12] = a.vid;
      pending.push_back(tagged_frame(2 * port, a.mac, b.mac, 0, 0, 0, 0, 0, 0, 70));
      pending.push_back(tagged_frame(2 * port, b.mac, a.mac, 1, 0, 0, 5, 0, 0, 70));
      pending.push_back(tagged_frame(2 * port, a.mac, a.mac, 1, 0, 0, 5, 0, 0, 70));
      drain();
    end

    $display("sid: a frame that hits both keys takes the null handle");
    for (int i = 0; i < 16; i++) begin
      stream_key_t n = keys[i];
      stream_key_t m = keys[i+16];
      bit [47:0] sa;
      bit done = 0;
      if (n.smac) continue;
      for (int attempt = 0; attempt < 16 && !done; attempt++) begin
        sa = random_mac();
        for (int half = 0; half < 2 && !done; half++) begin
          int base = half * 1024 + sid_set(half, 1, n.vid, sa) * 2;
          for (int way = 0; way < 2 && !done; way++) begin
            if (placed[base+way] < 0 && !sid_table[base+way].valid) begin
              sid_install(base + way, '{1, 1, sa, n.vid, n.handle ^ 10'h155});
              done = 1;
            end
          end
        end
      end
      check(done, "second key placed");
      pending.push_back(tagged_frame(2 * i % NUM_STREAMS, n.mac, sa, 1, 0, n.vid, 1, 0, 0, 70));
      pending.push_back(tagged_frame(2 * i % NUM_STREAMS, m.mac, sa, 1, 0, n.vid, 1, 0, 0, 70));
    end
    drain();

    $display("sid: entries move between halves under traffic");
    header_load = 50;
    for (int i = 0; i < 64; i++) begin
      stream_key_t k = keys[i];
      int from = -1;
      for (int slot = 0; slot < 2048; slot++) if (placed[slot] == i) from = slot;
      for (int r = 0; r < 8; r++)
      pending.push_back(tagged_frame(
                        $urandom_range(
                            NUM_STREAMS - 1
                        ),
                        k.smac ? random_mac() : k.mac,
                        k.smac ? k.mac : random_mac(),
                        1,
                        0,
                        k.vid,
                        0,
                        0,
                        0,
                        70
                        ));
      begin
        int half = (from >= 1024) ? 0 : 1;
        int base = half * 1024 + sid_set(half, k.smac, k.vid, k.mac) * 2;
        for (int way = 0; way < 2; way++) begin
          if (placed[base+way] < 0) begin
            sid_entry_t e = '{1, k.smac, k.mac, k.vid, k.handle};
            tbl_write(WTS_TBL_SID, base + way, sid_data(e));
            tbl_write(WTS_TBL_SID, from, '0);
            placed[base+way] = i;
            placed[from] = -1;
            sid_table[base+way] = e;
            sid_table[from] = '{default: 0};
            break;
          end
        end
      end
    end
    drain();
    header_load = 100;
  endtask

  // Stream filters, maximum SDU and latched blocking
  task automatic test_psfp();
    bit [127:0] rdata;
    int irq_count = 0;
    $display("psfp: filters on 16 streams");
    random_port_config();
    csr_port_stag = '0;
    for (int h = 0; h < 16; h++) begin
      filter_t f;
      f.valid = (h != 15);
      f.block_en = h[0];
      f.pmask = (h < 8) ? 8'hFF : 8'($urandom);
      f.max_sdu = (h == 2) ? 0 : 11'($urandom_range(200, 80));
      f.gate_id = 6'($urandom);
      f.gate_en = $urandom_range(1);
      f.meter_id = 9'($urandom);
      f.meter_en = $urandom_range(1);
      filter_install(100 + h, f, 0);
      sid_install(sid_set(0, 0, 12'd10 + h, 48'h0200_0000_0100 + h) * 2,
                  '{1, 0, 48'h0200_0000_0100 + h, 12'd10 + h, 10'(100 + h)});
    end
    tbl_read(WTS_TBL_FILTER, 103, rdata);
    check(rdata == filter_data(filters[103], 0), "filter entry reads back");

    $display("psfp: random lengths and errors at line rate");
    repeat (600) begin
      int h = $urandom_range(15);
      frame_t f = tagged_frame(
          $urandom_range(
              NUM_STREAMS - 1
          ),
          48'h0200_0000_0100 + h,
          random_mac(),
          1,
          0,
          12'd10 + h,
          3'($urandom),
          0,
          0,
          $urandom_range(
              260, 60)
      );
      f.fcs = $urandom_range(15) == 0;
      f.overflow = $urandom_range(31) == 0;
      pending.push_back(f);
    end
    drain();

    $display("psfp: latches read back and clear on write");
    for (int h = 100; h < 116; h++) begin
      tbl_read(WTS_TBL_FILTER, h, rdata);
      check(rdata == filter_data(filters[h], blocked[h]), $sformatf("filter %0d with latch", h));
      if (blocked[h]) irq_count++;
      filter_install(h, filters[h], 0);
    end
    check(irq_count > 0, "some filters blocked");
    header_load = 60;
    end_load = 50;
    repeat (300) begin
      int h = $urandom_range(15);
      pending.push_back(tagged_frame(
                        $urandom_range(
                            NUM_STREAMS - 1
                        ),
                        48'h0200_0000_0100 + h,
                        random_mac(),
                        1,
                        0,
                        12'd10 + h,
                        3'($urandom),
                        0,
                        0,
                        $urandom_range(
                            220, 60)
                        ));
    end
    drain();
    header_load = 100;
    end_load = 100;

    $display("psfp: bad table requests and unmapped registers");
    tbl_status(WTS_TBL_FILTER, WTS_TBL_OP_READ, 1024, WTS_TBL_BAD_INDEX);
    tbl_status(WTS_TBL_FILTER, WTS_TBL_OP_LOOKUP, 1, WTS_TBL_BAD_OP);
    tbl_status(WTS_TBL_SGATE_LIST, WTS_TBL_OP_INSERT, 0, WTS_TBL_BAD_OP);
    tbl_status(WTS_TBL_METER, WTS_TBL_OP_DELETE, 0, WTS_TBL_BAD_OP);
    reg_access(WTS_REG_SEL_PSFP, 0, 20'h21000);
    reg_access(WTS_REG_SEL_PSFP, 1, 20'h2FFFC);
  endtask

  // Sequence generation, splitting and the decision
  task automatic test_frer();
    bit [127:0] rdata;
    $display("frer: generation entries");
    random_port_config();
    csr_port_stag = '0;
    for (int h = 0; h < 8; h++) begin
      gen_t g;
      g.gen_en = (h != 7);
      g.rcv_en = (h == 5);
      g.rcv_index = 8'($urandom);
      g.seq = (h == 3) ? 16'hFFFE : 16'($urandom);
      g.split = (h >= 4) ? 12'($urandom) : 12'd0;
      g.strip = 12'($urandom);
      gen_install(200 + h, g);
      sid_install(1024 + sid_set(1, 1, 12'd20 + h, 48'h0200_0000_0200 + h) * 2 + 1,
                  '{1, 1, 48'h0200_0000_0200 + h, 12'd20 + h, 10'(200 + h)});
    end
    gens[204].split = 12'h001;
    gen_install(204, gens[204]);
    tbl_read(WTS_TBL_GEN, 203, rdata);
    check(rdata == gen_data(gens[203]), "gen entry reads back");

    $display("frer: back-to-back frames of one handle");
    repeat (40) begin
      pending.push_back(
          tagged_frame(
          2, 48'h0000_0000_0FF0, 48'h0200_0000_0203, 1, 0, 12'd23, 3'($urandom), 0, 0, 100));
    end
    drain();

    $display("frer: split copies outside the forwarding result");
    gens[206].split = 12'h0F3;
    gen_install(206, gens[206]);
    repeat (4) begin
      pending.push_back(
          tagged_frame(
          16, 48'h0000_0000_0003, 48'h0200_0000_0206, 1, 0, 12'd26, 3'($urandom), 0, 0, 100));
      pending.push_back(
          tagged_frame(
          17, 48'h0000_0000_0000, 48'h0200_0000_0206, 1, 0, 12'd26, 3'($urandom), 0, 0, 100));
    end
    drain();
    gens[206].split = 12'h00C;
    gen_install(206, gens[206]);
    repeat (4) begin
      pending.push_back(
          tagged_frame(
          16, 48'h0000_0000_00F0, 48'h0200_0000_0206, 1, 0, 12'd26, 3'($urandom), 0, 0, 100));
    end
    drain();
    gens[206].split = 12'($urandom);
    gen_install(206, gens[206]);

    $display("frer: random mix with R-TAGs, drops and splits");
    repeat (800) begin
      int h = $urandom_range(7);
      int kind = $urandom_range(9);
      bit [47:0] da = {36'($urandom), 12'($urandom)};
      frame_t f;
      da[40] = 0;
      if (kind == 0) da = 48'h0180_C200_0003;
      f = tagged_frame(
          $urandom_range(
              NUM_STREAMS - 1
          ),
          da,
          48'h0200_0000_0200 + h,
          1,
          0,
          kind == 1 ? 12'hFFF : 12'd20 + h,
          3'($urandom),
          $urandom_range(
              2
          ) == 0,
          16'($urandom),
          100
      );
      if (kind == 2) begin
        f.b[16] = 8'h81;
        f.b[17] = 8'h00;
        f.b[20] = 8'h81;
        f.b[21] = 8'h00;
      end
      pending.push_back(f);
    end
    header_load = 80;
    end_load = 70;
    drain();
    header_load = 100;
    end_load = 100;

    $display("frer: counters read back");
    for (int h = 200; h < 208; h++) begin
      tbl_read(WTS_TBL_GEN, h, rdata);
      check(rdata == gen_data(gens[h]), $sformatf("gen entry %0d after traffic", h));
    end

    $display("frer: table writes to other entries under traffic");
    repeat (200) begin
      int h = $urandom_range(3);
      pending.push_back(tagged_frame(
                        $urandom_range(
                            NUM_STREAMS - 1
                        ),
                        48'h0000_0000_0FF0,
                        48'h0200_0000_0200 + h,
                        1,
                        0,
                        12'd20 + h,
                        0,
                        0,
                        0,
                        100
                        ));
    end
    for (int i = 0; i < 20; i++) begin
      gen_t g = '{1, 0, 8'd0, 16'($urandom), 12'($urandom), 12'd0};
      gen_install(500 + i, g);
      tbl_read(WTS_TBL_GEN, 500 + i, rdata);
      check(rdata == gen_data(g), "gen entry written under traffic");
    end
    drain();

    $display("frer: reserved table and register window");
    tbl_status(WTS_TBL_GEN, WTS_TBL_OP_READ, 1024, WTS_TBL_BAD_INDEX);
    tbl_status(WTS_TBL_GEN, WTS_TBL_OP_FLUSH, 1, WTS_TBL_BAD_OP);
    tbl_status(WTS_TBL_RECOVERY, WTS_TBL_OP_FLUSH, 0, WTS_TBL_BAD_OP);
    tbl_status(WTS_TBL_RECOVERY, WTS_TBL_OP_READ, 256, WTS_TBL_BAD_INDEX);
    reg_access(WTS_REG_SEL_FRER, 0, 20'h30010);
    reg_access(WTS_REG_SEL_FRER, 1, 20'h30000);
  endtask

  // Recovery helpers. A table write takes its microsecond this many cycles
  // before the tbl_op task returns.
  localparam int WRITE_TIME_CYCLES = 2;

  task automatic rcv_install(int index, rcv_t r);
    tbl_write(WTS_TBL_RECOVERY, index, rcv_data(r));
    r.hist_len = r.hist_len < 2 ? 2 : r.hist_len > 32 ? 32 : r.hist_len;
    r.paths = r.paths == 0 ? 1 : r.paths;
    r.seq = 0;
    r.history = 0;
    r.take_any = 1;
    r.pass_time = (cycle - WRITE_TIME_CYCLES) / CYCLES_PER_US;
    r.diff = 0;
    r.test_time = r.pass_time;
    r.reset_time = r.pass_time;
    rcvs[index] = r;
    exp_latent[index].delete();
    exp_latent_reset[index].delete();
  endtask

  // Null stream identification of one DA and VID to a handle with recovery
  task automatic rcv_stream(bit [47:0] da, bit [11:0] vid, int handle, int index);
    sid_install(sid_set(0, 0, vid, da) * 2, '{1, 0, da, vid, 10'(handle)});
    gen_install(handle, '{0, 1, 8'(index), 16'd0, 12'd0, 12'd0});
  endtask

  // Expire the reset timer of an idle function in the model
  function automatic void rcv_expire(int i, longint now);
    if (rcvs[i].en && !rcvs[i].take_any && rcvs[i].timeout != 0 &&
        now - rcvs[i].pass_time >= rcvs[i].timeout) begin
      exp_rcv[i].push_back(WTS_FRER_RESET);
      rcvs[i].take_any = 1;
      rcvs[i].history  = 0;
    end
    rcv_latent(i, now);
  endfunction

  // Wait past every timer, let the model expire them, then compare the events of every function
  task automatic rcv_settle(int wait_us);
    longint settled;
    repeat (wait_us * CYCLES_PER_US) @(negedge clk);
    settled = cycle / CYCLES_PER_US;
    for (int i = 0; i < NUM_RECOVERY; i++) rcv_expire(i, settled);
    repeat (2000) @(negedge clk);
    for (int i = 0; i < NUM_RECOVERY; i++) begin
      while (exp_latent[i].size() != 0 && exp_latent[i][0] <= settled) begin
        check(0, $sformatf(
              "recovery %0d: latent error of the test at %0d us missing", i, exp_latent[i][0]));
        void'(exp_latent[i].pop_front());
      end
      while (exp_latent_reset[i].size() != 0 && exp_latent_reset[i][0] <= settled) begin
        check(0, $sformatf(
              "recovery %0d: latent reset due at %0d us missing", i, exp_latent_reset[i][0]));
        void'(exp_latent_reset[i].pop_front());
      end
    end
    for (int i = 0; i < NUM_RECOVERY; i++) begin
      if (exp_rcv[i].size() != 0) begin
        int counts[16];
        foreach (exp_rcv[i][e]) counts[exp_rcv[i][e]]++;
        $display(
            "  recovery %0d: %0d events (passed %0d, discarded %0d, out of order %0d, rogue %0d, lost %0d, tagless %0d, reset %0d)",
            i, exp_rcv[i].size(), counts[WTS_FRER_PASSED], counts[WTS_FRER_DISCARDED],
            counts[WTS_FRER_OUT_OF_ORDER], counts[WTS_FRER_ROGUE], counts[WTS_FRER_LOST],
            counts[WTS_FRER_TAGLESS], counts[WTS_FRER_RESET]);
      end
      check(got_rcv[i] == exp_rcv[i], $sformatf(
            "recovery %0d events: got %p expected %p", i, got_rcv[i], exp_rcv[i]));
      exp_rcv[i].delete();
      got_rcv[i].delete();
    end
  endtask

  // Read a function back and compare its state with the model
  task automatic rcv_compare(int index);
    bit [127:0] rdata;
    bit [31:0] window;
    longint idle = cycle / CYCLES_PER_US - rcvs[index].pass_time;
    if (rcvs[index].timeout != 0 && !rcvs[index].take_any && idle >= rcvs[index].timeout - 1 &&
        idle <= rcvs[index].timeout + 1) begin
      $display("  recovery %0d: read-back skipped, its timer is within 1 us of expiry", index);
      return;
    end
    rcv_expire(index, cycle / CYCLES_PER_US);
    tbl_read(WTS_TBL_RECOVERY, index, rdata);
    window = (rcvs[index].hist_len >= 32) ? 32'hFFFF_FFFF : (32'd1 << rcvs[index].hist_len) - 1;
    check(rdata[RCV_HIST_LEN_LSB+:6] == rcvs[index].hist_len, "recovery history length reads back");
    check(rdata[RCV_TAKE_ANY] == rcvs[index].take_any, $sformatf(
          "recovery %0d take-any %0d", index, rdata[RCV_TAKE_ANY]));
    if (!rcvs[index].take_any) begin
      check(rdata[RCV_SEQ_LSB+:16] == rcvs[index].seq, $sformatf(
            "recovery %0d sequence %h expected %h", index, rdata[RCV_SEQ_LSB+:16], rcvs[index].seq
            ));
      check((rdata[RCV_HISTORY_LSB+:32] & window) == rcvs[index].history, $sformatf(
            "recovery %0d history %h expected %h",
            index,
            rdata[RCV_HISTORY_LSB+:32],
            rcvs[index].history
            ));
    end
  endtask

  typedef struct {
    int key;
    frame_t f;
  } arrival_t;

  // Two member streams of one sequence, with loss, duplicates, reordering, rogues and errors.
  // Each copy gets an arrival key: its number, a path delay of up to 3 numbers for the
  // second member, and sometimes a jitter of up to 4, and the copies are merged by key.
  task automatic rcv_members(int stream_a, int stream_b, bit [47:0] da, bit [11:0] vid,
                             bit [15:0] start, int count, int loss, int dup, int swap, int rogue,
                             int tagless, int error);
    arrival_t arrivals[$];
    int streams[2] = '{stream_a, stream_b};
    int delay = $urandom_range(3);
    for (int m = 0; m < 2; m++) begin
      for (int n = 0; n < count; n++) begin
        arrival_t a;
        bit [15:0] seq = start + 16'(n);
        bit rtag = $urandom_range(99) >= tagless;
        if ($urandom_range(99) < loss) continue;
        if ($urandom_range(99) < rogue) seq = 16'($urandom);
        a.f = tagged_frame(
            streams[m],
            da,
            random_mac(),
            1,
            0,
            vid,
            3'($urandom),
            rtag,
            seq,
            $urandom_range(
                1500, 60)
        );
        a.f.fcs = $urandom_range(99) < error;
        a.key = 8 * (n + (m == 1 ? delay : 0)) + 2 * m;
        if ($urandom_range(99) < swap) a.key += 8 * $urandom_range(4, 1);
        arrivals.push_back(a);
        if ($urandom_range(99) < dup) begin
          a.key += 1;
          arrivals.push_back(a);
        end
      end
    end
    arrivals.sort(x) with (x.key);
    foreach (arrivals[i]) pending.push_back(arrivals[i].f);
  endtask

  // Vector and match recovery under random loss, duplication and reordering
  task automatic test_frer_rcv();
    int lengths[6] = '{1, 2, 4, 8, 32, 0};
    lengths[0] = $urandom_range(1) ? 0 : 1;
    $display("frer_rcv: recovery functions and their streams");
    random_port_config();
    csr_port_stag = '0;
    lengths[5] = $urandom_range(31, 3);
    for (int k = 0; k < 8; k++) begin
      rcv_stream(48'h0200_0000_10F0 + 48'(k) * 48'h1_0000, 12'd40 + 12'(k), 600 + k, 30 + k);
    end

    foreach (lengths[k]) begin
      rcv_t r = '{default: 0};
      bit [15:0] start = 16'($urandom);
      r.en = 1;
      r.hist_len = lengths[k];
      r.take_no_seq = $urandom_range(1);
      r.timeout = $urandom_range(4, 1);
      rcv_install(30 + k, r);
      $display("frer_rcv: vector recovery, history %0d, reset after %0d us, from %h", lengths[k],
               r.timeout, start);
      rcv_members(2 * $urandom_range(5), 2 * $urandom_range(11, 6),
                  48'h0200_0000_10F0 + 48'(k) * 48'h1_0000, 12'd40 + 12'(k), start, 300, 15, 8, 10,
                  2, 3, 3);
      drain();
      rcv_compare(30 + k);
      rcv_settle(6);
      rcv_compare(30 + k);
    end

    begin
      rcv_t r = '{default: 0};
      r.en = 1;
      r.match = 1;
      r.hist_len = 4;
      rcv_install(36, r);
      $display("frer_rcv: match recovery");
      rcv_members(4, 16, 48'h0200_0000_10F0 + 48'h6_0000, 12'd46, 16'($urandom), 300, 15, 8, 10, 2,
                  3, 3);
      drain();
      rcv_settle(1);
      rcv_compare(36);
    end

    $display("frer_rcv: two functions interleaved, back to back");
    for (int k = 0; k < 2; k++) begin
      rcv_t r = '{default: 0};
      r.en = 1;
      r.hist_len = 16;
      r.match = (k == 1);
      rcv_install(30 + k, r);
    end
    begin
      frame_t first[$];
      rcv_members(0, 10, 48'h0200_0000_10F0, 12'd40, 16'hFF00, 200, 10, 10, 10, 1, 2, 2);
      first = pending;
      pending.delete();
      rcv_members(2, 12, 48'h0200_0000_10F0 + 48'h1_0000, 12'd41, 16'h1234, 200, 10, 10, 10, 1, 2,
                  2);
      begin
        frame_t second[$] = pending;
        pending.delete();
        while (first.size() != 0 || second.size() != 0) begin
          if (second.size() == 0 || (first.size() != 0 && $urandom_range(1)))
            pending.push_back(first.pop_front());
          else pending.push_back(second.pop_front());
        end
      end
    end
    end_load = 70;
    drain();
    end_load = 100;
    rcv_settle(1);
    rcv_compare(30);
    rcv_compare(31);

    $display("frer_rcv: disabled function and table status");
    rcvs[33].en = 0;
    tbl_write(WTS_TBL_RECOVERY, 33, '0);
    rcv_members(6, 14, 48'h0200_0000_10F0 + 48'h3_0000, 12'd43, 16'd0, 50, 0, 20, 0, 0, 0, 0);
    drain();
    rcv_settle(1);
    tbl_status(WTS_TBL_RECOVERY, WTS_TBL_OP_INSERT, 3, WTS_TBL_BAD_OP);
    tbl_status(WTS_TBL_RECOVERY, WTS_TBL_OP_WRITE, 300, WTS_TBL_BAD_INDEX);
  endtask

  // Sequence wrap with duplicates across a reset timeout, and latent errors
  task automatic test_frer_wrap();
    rcv_t r = '{default: 0};
    int   earlier;
    $display("frer_wrap: vector recovery with a 20 us reset timer");
    random_port_config();
    csr_port_stag = '0;
    rcv_stream(48'h0200_0000_20F0, 12'd50, 700, 40);
    rcv_stream(48'h0200_0000_30F0, 12'd51, 701, 41);
    r.en = 1;
    r.hist_len = 8;
    r.timeout = 20;
    rcv_install(40, r);

    $display("frer_wrap: wrap with duplicates on both members");
    rcv_members(2, 8, 48'h0200_0000_20F0, 12'd50, 16'hFFF4, 24, 0, 20, 20, 0, 0, 0);
    drain();
    rcv_settle(2);
    rcv_compare(40);

    $display("frer_wrap: idle past the timeout, the timer resets the function");
    rcv_settle(60);
    rcv_compare(40);
    check(rcvs[40].take_any, "model took the reset");

    $display("frer_wrap: numbers delivered before the reset come again across the wrap");
    rcv_members(2, 8, 48'h0200_0000_20F0, 12'd50, 16'hFFF8, 16, 0, 20, 20, 0, 0, 0);
    drain();
    rcv_settle(5);
    rcv_members(2, 8, 48'h0200_0000_20F0, 12'd50, 16'h0008, 12, 10, 20, 20, 0, 0, 0);
    drain();
    rcv_settle(2);
    rcv_compare(40);

    $display("frer_wrap: the timeout hits between duplicates of one number");
    for (int n = 0; n < 6; n++) begin
      frame_t f = tagged_frame(
          2, 48'h0200_0000_20F0, random_mac(), 1, 0, 12'd50, 0, 1, 16'hFFFE + 16'(n), 100
      );
      pending.push_back(f);
      drain();
      repeat ((n % 2 == 0 ? 2 : 30) * CYCLES_PER_US) @(negedge clk);
      f.stream = 8;
      pending.push_back(f);
      drain();
    end
    rcv_settle(40);
    rcv_compare(40);

    $display("frer_wrap: latent error on a function that loses one member");
    r = '{default: 0};
    r.en = 1;
    r.hist_len = 8;
    r.latent_en = 1;
    r.paths = 2;
    r.limit = 3;
    r.period = 30;
    r.reset_period = 1;
    rcv_install(41, r);
    rcv_members(2, 8, 48'h0200_0000_30F0, 12'd51, 16'd100, 20, 0, 0, 0, 0, 0, 0);
    pending = pending.find(x) with (x.stream == 2);
    drain();
    rcv_settle(70);
    check(latent_events > 0, "latent error found");
    check(latent_irqs == latent_events, "one latent interrupt per latent error");
    earlier = latent_events;
    $display("frer_wrap: both members healthy, no latent error");
    rcv_install(41, r);
    for (int n = 0; n < 40; n++) begin
      frame_t f = tagged_frame(
          2, 48'h0200_0000_30F0, random_mac(), 1, 0, 12'd51, 0, 1, 16'd120 + 16'(n), 100
      );
      pending.push_back(f);
      f.stream = 8;
      pending.push_back(f);
    end
    drain();
    rcv_settle(70);
    check(latent_events == earlier, $sformatf(
          "no latent error with both members, %0d new", latent_events - earlier));
  endtask

  // One frame of a member stream whose end reaches recovery in the given microsecond
  task automatic rcv_frame_at(int stream, bit [47:0] da, bit [11:0] vid, bit [15:0] seq,
                              longint at_us);
    longint target = at_us * CYCLES_PER_US + CYCLES_PER_US / 2 - 16;
    check(cycle < target, $sformatf("frame for %0d us sent in time", at_us));
    while (cycle < target) @(negedge clk);
    pending.push_back(tagged_frame(stream, da, random_mac(), 1, 0, vid, 0, 1, seq, 100));
    drain();
  endtask

  // Latent errors seen on one function since the given count
  task automatic latent_expect(int index, int since, int expected, string what);
    check(
        latent_function_events[index] - since == expected, $sformatf(
        "%s: %0d latent errors, expected %0d", what, latent_function_events[index] - since, expected
        ));
  endtask

  // Latent error detection: the limit, negative differences and the period edges
  task automatic test_frer_latent();
    rcv_t r;
    bit [127:0] rdata;
    int since;
    bit [47:0] da = 48'h0200_0000_40F0;
    $display("frer_latent: a function with two member streams");
    random_port_config();
    csr_port_stag = '0;
    rcv_stream(da, 12'd60, 710, 50);

    $display("frer_latent: two paths, one member, difference equal to the limit");
    r = '{default: 0};
    r.en = 1;
    r.hist_len = 8;
    r.latent_en = 1;
    r.paths = 2;
    r.limit = 5;
    r.period = 20;
    r.reset_period = 1;
    rcv_install(50, r);
    since = latent_function_events[50];
    for (int n = 0; n < 5; n++)
      pending.push_back(tagged_frame(2, da, random_mac(), 1, 0, 12'd60, 0, 1, 16'(100 + n), 100));
    drain();
    rcv_settle(25);
    latent_expect(50, since, 0, "difference 5 against limit 5");
    $display("frer_latent: one more frame, difference one above the limit");
    pending.push_back(tagged_frame(2, da, random_mac(), 1, 0, 12'd60, 0, 1, 16'd105, 100));
    drain();
    since = latent_function_events[50];
    rcv_settle(20);
    latent_expect(50, since, 1, "difference 6 against limit 5");

    $display("frer_latent: one path with surplus duplicates, negative difference");
    r.paths = 0;
    r.limit = 4;
    rcv_install(50, r);
    tbl_read(WTS_TBL_RECOVERY, 50, rdata);
    check(rdata[RCV_PATHS_LSB+:4] == 1, $sformatf(
          "paths 0 reads back as %0d, expected 1", rdata[RCV_PATHS_LSB+:4]));
    since = latent_function_events[50];
    for (int n = 0; n < 4; n++) begin
      frame_t f = tagged_frame(2, da, random_mac(), 1, 0, 12'd60, 0, 1, 16'(200 + n), 100);
      pending.push_back(f);
      f.stream = 8;
      pending.push_back(f);
    end
    drain();
    rcv_settle(25);
    latent_expect(50, since, 0, "difference -4 against limit 4");
    begin
      frame_t f = tagged_frame(2, da, random_mac(), 1, 0, 12'd60, 0, 1, 16'd204, 100);
      pending.push_back(f);
      f.stream = 8;
      pending.push_back(f);
    end
    drain();
    since = latent_function_events[50];
    rcv_settle(20);
    latent_expect(50, since, 1, "difference -5 against limit 4");

    $display("frer_latent: three paths with one lost, difference +1 per number");
    r.paths  = 3;
    r.limit  = 3;
    r.period = 40;
    rcv_install(50, r);
    since = latent_function_events[50];
    for (int n = 0; n < 4; n++) begin
      frame_t f = tagged_frame(2, da, random_mac(), 1, 0, 12'd60, 0, 1, 16'(300 + n), 100);
      pending.push_back(f);
      f.stream = 8;
      pending.push_back(f);
      drain();
      if (n == 2) begin
        rcv_settle(45);
        latent_expect(50, since, 0, "difference 3 against limit 3");
        since = latent_function_events[50];
      end
    end
    rcv_settle(45);
    latent_expect(50, since, 1, "difference 4 against limit 3");

    $display("frer_latent: a frame in the microsecond before a test");
    r.paths = 2;
    r.limit = 0;
    r.period = 40;
    r.reset_period = 0;
    rcv_install(50, r);
    since = latent_function_events[50];
    rcv_frame_at(2, da, 12'd60, 16'd400, rcvs[50].test_time + 39);
    rcv_settle(2);
    latent_expect(50, since, 1, "frame counted by the test after it");

    $display("frer_latent: a frame in the microsecond of a test");
    rcv_install(50, r);
    since = latent_function_events[50];
    rcv_frame_at(2, da, 12'd60, 16'd500, rcvs[50].test_time + 40);
    rcv_settle(2);
    latent_expect(50, since, 0, "frame left to the next test");
    since = latent_function_events[50];
    rcv_settle(40);
    latent_expect(50, since, 1, "frame counted by the next test");

    $display("frer_latent: a frame in the microsecond before a reset that shares a test");
    r.period = 32;
    r.reset_period = 1;
    rcv_install(50, r);
    since = latent_function_events[50];
    rcv_frame_at(2, da, 12'd60, 16'd600, rcvs[50].reset_time + RCV_RESET_UNIT - 1);
    rcv_settle(40);
    latent_expect(50, since, 1, "test before the reset sees the frame");

    $display("frer_latent: a frame in the microsecond of a reset that shares a test");
    rcv_install(50, r);
    since = latent_function_events[50];
    rcv_frame_at(2, da, 12'd60, 16'd700, rcvs[50].reset_time + RCV_RESET_UNIT);
    rcv_settle(2);
    latent_expect(50, since, 0, "frame left to the next interval");
    since = latent_function_events[50];
    rcv_settle(32);
    latent_expect(50, since, 1, "frame counted after the reset");
    check(frames_before_test > 0 && frames_at_test > 0, $sformatf(
          "frames before and at a test: %0d and %0d", frames_before_test, frames_at_test));
    check(frames_before_reset > 0 && frames_at_reset > 0, $sformatf(
          "frames before and at a reset: %0d and %0d", frames_before_reset, frames_at_reset));

    $display("frer_latent: random loss and duplicates on four functions");
    for (int k = 0; k < 4; k++) begin
      rcv_stream(48'h0200_0000_60F0 + 48'(k) * 48'h1_0000, 12'd70 + 12'(k), 720 + k, 60 + k);
      r = '{default: 0};
      r.en = 1;
      r.match = (k == 3);
      r.hist_len = $urandom_range(32, 2);
      r.latent_en = 1;
      r.paths = $urandom_range(4);
      r.limit = $urandom_range(8);
      r.period = $urandom_range(30, 5);
      r.reset_period = 1;
      r.timeout = 10;
      rcv_install(60 + k, r);
    end
    header_load = 40;
    for (int round = 0; round < 3; round++) begin
      frame_t mixed[$];
      for (int k = 0; k < 4; k++) begin
        rcv_members(2 * k, 2 * k + 10, 48'h0200_0000_60F0 + 48'(k) * 48'h1_0000, 12'd70 + 12'(k),
                    16'(60 * round), 60, 20, 15, 10, 2, 2, 2);
        foreach (pending[i]) mixed.push_back(pending[i]);
        pending.delete();
      end
      mixed.shuffle();
      foreach (mixed[i]) pending.push_back(mixed[i]);
      drain();
      rcv_settle($urandom_range(120, 20));
    end
    header_load = 100;
    rcv_settle(300);
    for (int k = 0; k < 4; k++)
      $display(
          "frer_latent: recovery %0d, paths %0d, limit %0d, test period %0d us, %0d latent errors",
          60 + k,
          rcvs[60+k].paths,
          rcvs[60+k].limit,
          rcvs[60+k].period,
          latent_function_events[60+k]
      );
    check(latent_irqs == latent_events, $sformatf(
          "%0d latent interrupts for %0d latent errors", latent_irqs, latent_events));
    $display("frer_latent: %0d latent resets counted", latent_reset_events);
    check(latent_reset_events > 0, "latent resets counted");
  endtask

  // Sequence wrap with duplicates across a reset timeout, for several history lengths
  task automatic test_frer_wrap_lengths();
    int lengths[5] = '{2, 4, 17, 32, 0};
    bit [47:0] da = 48'h0200_0000_70F0;
    $display("frer_wrap_lengths: one function, two member streams, 20 us reset timer");
    random_port_config();
    csr_port_stag = '0;
    rcv_stream(da, 12'd80, 730, 70);
    foreach (lengths[k]) begin
      rcv_t r = '{default: 0};
      r.en = 1;
      r.match = (lengths[k] == 0);
      r.hist_len = r.match ? 4 : lengths[k];
      r.timeout = 20;
      rcv_install(70, r);
      if (r.match) $display("frer_wrap_lengths: match recovery");
      else $display("frer_wrap_lengths: vector recovery, history %0d", lengths[k]);

      $display("frer_wrap_lengths:   wrap with duplicates and reordering on both members");
      rcv_members(2, 8, da, 12'd80, 16'hFFF0 - 16'(lengths[k]), 40, 10, 25, 25, 0, 0, 0);
      drain();
      rcv_settle(2);
      rcv_compare(70);

      $display("frer_wrap_lengths:   the timeout between the copies of numbers around the wrap");
      for (int n = 0; n < 8; n++) begin
        int gaps[8] = '{2, 19, 20, 21, 30, 1, 25, 0};
        frame_t f = tagged_frame(2, da, random_mac(), 1, 0, 12'd80, 0, 1, 16'hFFFC + 16'(n), 100);
        pending.push_back(f);
        drain();
        repeat (gaps[n] * CYCLES_PER_US + $urandom_range(CYCLES_PER_US - 1)) @(negedge clk);
        f.stream = 8;
        pending.push_back(f);
        drain();
      end
      rcv_settle(2);
      rcv_compare(70);

      $display("frer_wrap_lengths:   late copies of the numbers before the wrap after a reset");
      for (int n = 0; n < 6; n++)
      pending.push_back(tagged_frame(2, da, random_mac(), 1, 0, 12'd80, 0, 1, 16'hFFFD + 16'(n), 100
                        ));
      drain();
      rcv_settle(30);
      for (int n = 0; n < 6; n++)
      pending.push_back(tagged_frame(8, da, random_mac(), 1, 0, 12'd80, 0, 1, 16'hFFFD + 16'(n), 100
                        ));
      for (int n = 0; n < 6; n++)
      pending.push_back(tagged_frame(2, da, random_mac(), 1, 0, 12'd80, 0, 1, 16'hFFFD + 16'(n), 100
                        ));
      drain();
      rcv_settle(2);
      rcv_compare(70);
      rcv_settle(30);
    end
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset
  task automatic test_reset();
    bit [127:0] rdata;
    bit [  3:0] status;
    $display("reset: traffic, then reset in mid-flight");
    random_port_config();
    sid_install(10, '{1, 0, 48'h0200_0000_0300, 12'd30, 10'd300});
    filter_install(300, '{1, 1, 8'hFF, 11'd90, 6'd0, 0, 9'd0, 0}, 0);
    gen_install(300, '{1, 0, 8'd0, 16'd7, 12'd0, 12'd0});
    repeat (40)
      pending.push_back(tagged_frame(
                        $urandom_range(
                            NUM_STREAMS - 1
                        ),
                        48'h0200_0000_0300,
                        random_mac(),
                        1,
                        0,
                        12'd30,
                        0,
                        0,
                        0,
                        100
                        ));
    repeat (30) @(negedge clk);
    rst_n <= 1'b0;
    pending.delete();
    open_frames.delete();
    exp_ph.delete();
    exp_sf.delete();
    exp_dec.delete();
    exp_prs_end.delete();
    exp_psfp_end.delete();
    exp_frer_end.delete();
    exp_irq.delete();
    exp_psfp_stat.delete();
    exp_frer_stat.delete();
    foreach (stream_open[i]) stream_open[i] = 0;
    foreach (stream_tag[i]) stream_tag[i] = 0;
    foreach (sid_table[i]) sid_table[i] = '{default: 0};
    foreach (filters[i]) filters[i] = '{default: 0};
    foreach (blocked[i]) blocked[i] = 0;
    foreach (gens[i]) gens[i] = '{default: 0};
    foreach (contexts[i]) contexts[i] = '{default: 0};
    foreach (rcv_contexts[i]) rcv_contexts[i] = '{default: 0};
    foreach (rcvs[i]) rcvs[i] = '{default: 0};
    foreach (exp_rcv[i]) exp_rcv[i].delete();
    foreach (got_rcv[i]) got_rcv[i].delete();
    repeat (3) @(negedge clk);

    // Request a table read in the first cycle after reset
    rst_n <= 1'b1;
    csr_tbl_valid <= 1'b1;
    csr_tbl_id <= WTS_TBL_GEN;
    csr_tbl_op <= WTS_TBL_OP_READ;
    csr_tbl_index <= 16'd300;
    @(negedge clk);
    csr_tbl_valid <= 1'b0;
    wait (frer_tbl_ack);
    rdata  = frer_tbl_rdata;
    status = frer_tbl_status;
    check(status == WTS_TBL_OK && rdata == 0, "gen entry cleared by the sweep");
    check(prs_init_done && psfp_init_done && frer_init_done, "sweeps done before the answer");
    tbl_read(WTS_TBL_SID, 10, rdata);
    check(rdata == 0, "sid entry cleared");
    tbl_read(WTS_TBL_FILTER, 300, rdata);
    check(rdata == 0, "filter entry cleared");

    $display("reset: traffic after reset");
    sid_install(10, '{1, 0, 48'h0200_0000_0300, 12'd30, 10'd300});
    gen_install(300, '{1, 0, 8'd0, 16'd7, 12'd0, 12'd0});
    repeat (40)
      pending.push_back(tagged_frame(
                        $urandom_range(
                            NUM_STREAMS - 1
                        ),
                        48'h0200_0000_0300,
                        random_mac(),
                        1,
                        0,
                        12'd30,
                        0,
                        0,
                        0,
                        100
                        ));
    drain();
  endtask

  // Table writes and reads of the stream identification table while every
  // slot but the management slot carries a header. The wait is taken from the
  // cycle before the request to the cycle of the ack, one more than the
  // request-to-ack time.
  task automatic test_sid_bound();
    int worst = 0;
    int late = 0;
    int requests = 0;
    bit done = 0;
    $display("sid: table requests at full header load");
    header_load = 100;
    for (int i = 0; i < 4000; i++) begin
      pending.push_back(tagged_frame(i % NUM_STREAMS, random_mac(), random_mac(), 1, 0,
                                     $urandom_range(4094, 1), 0, 0, 0, 80));
    end
    fork
      begin
        drain();
        done = 1;
      end
      while (!done) begin
        int index = $urandom_range(2047);
        int waited;
        longint unsigned start;
        bit [127:0] rdata;
        sid_entry_t e = '{1, 1, random_mac(), 12'($urandom_range(4094, 1)), 10'($urandom)};
        start = cycle;
        tbl_write(WTS_TBL_SID, index, sid_data(e));
        waited = int'(cycle - start);
        if (waited > worst) worst = waited;
        if (waited > SID_TABLE_BOUND) late++;
        start = cycle;
        tbl_read(WTS_TBL_SID, index, rdata);
        waited = int'(cycle - start);
        if (waited > worst) worst = waited;
        if (waited > SID_TABLE_BOUND) late++;
        check(rdata == sid_data(e), $sformatf("sid entry %0d reads back under load", index));
        requests += 2;
        if (requests % 100 == 0) $display("  %0d requests at cycle %0d", requests, cycle);
      end
    join
    $display("sid: %0d requests, worst wait %0d cycles, bound %0d", requests, worst,
             SID_TABLE_BOUND);
    check(requests >= 100, $sformatf("%0d requests under load", requests));
    check(late == 0, $sformatf("%0d table requests over the bound", late));
  endtask

  initial begin
    string test_name;
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));
    time_stamp = 112'h1234_0000_0000_0000_0000;
    $display("tb_wts_hdr: test %s, seed %0d", test_name, seed);
    foreach (sid_table[i]) sid_table[i] = '{default: 0};
    foreach (filters[i]) filters[i] = '{default: 0};
    foreach (gens[i]) gens[i] = '{default: 0};
    foreach (rcvs[i]) rcvs[i] = '{default: 0};
    latent_events = 0;
    latent_irqs = 0;
    frames_before_test = 0;
    frames_at_test = 0;
    frames_before_reset = 0;
    frames_at_reset = 0;
    foreach (latent_function_events[i]) latent_function_events[i] = 0;
    latent_reset_events = 0;
    foreach (latent_reset_function_events[i]) latent_reset_function_events[i] = 0;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    wait (prs_init_done && psfp_init_done && frer_init_done);
    $display("init sweeps done at cycle %0d", cycle);
    if (test_name == "parse" || test_name == "all") test_parse();
    if (test_name == "sid" || test_name == "all") test_sid();
    if (test_name == "sid_bound" || test_name == "all") test_sid_bound();
    if (test_name == "psfp" || test_name == "all") test_psfp();
    if (test_name == "frer" || test_name == "all") test_frer();
    if (test_name == "frer_rcv" || test_name == "all") test_frer_rcv();
    if (test_name == "frer_wrap" || test_name == "all") test_frer_wrap();
    if (test_name == "frer_latent" || test_name == "all") test_frer_latent();
    if (test_name == "frer_wrap_lengths" || test_name == "all") test_frer_wrap_lengths();
    if (test_name == "reset" || test_name == "all") test_reset();
    repeat (20) @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
