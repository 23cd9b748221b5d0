+incdir+rtl/include
rtl/common/wts_fifo.v
rtl/common/wts_fifo_ram.v
rtl/common/wts_ram_1r1w.v
rtl/common/wts_ram_1rw.v
rtl/common/wts_reset_sync.v
rtl/common/wts_rr_arb.v
rtl/common/wts_sync.v
rtl/ptp/wts_ptp.v
rtl/ptp/wts_ptp_pps.v
rtl/ptp/wts_ptp_time_add.v
rtl/rx/wts_rx.v
rtl/rx/wts_rx_arb.v
rtl/rx/wts_rx_stamp.v
rtl/rx/wts_rx_stream.v
rtl/rx/wts_rx_write.v
rtl/prs/wts_prs.v
rtl/prs/wts_prs_hash.v
rtl/prs/wts_prs_sid.v
rtl/fdb/wts_fdb.v
rtl/fdb/wts_fdb_age_timer.v
rtl/fdb/wts_fdb_hash.v
rtl/fdb/wts_fdb_learn_queue.v
rtl/fdb/wts_fdb_update.v
rtl/fdb/wts_fdb_ways.v
rtl/psfp/wts_psfp.v
rtl/psfp/wts_psfp_filter.v
rtl/psfp/wts_psfp_gate.v
rtl/psfp/wts_psfp_gate_regs.v
rtl/psfp/wts_psfp_gate_store.v
rtl/psfp/wts_psfp_gate_time.v
rtl/psfp/wts_psfp_meter.v
rtl/frer/wts_frer.v
rtl/frer/wts_frer_dec.v
rtl/frer/wts_frer_gen.v
rtl/frer/wts_frer_rcv.v
rtl/frer/wts_frer_rcv_alg.v
rtl/frer/wts_frer_stat.v
rtl/bm/wts_bm.v
rtl/bm/wts_bm_admit.v
rtl/bm/wts_bm_drop.v
rtl/bm/wts_bm_free.v
rtl/bm/wts_bm_read.v
rtl/bm/wts_bm_read_beat.v
rtl/bm/wts_bm_read_group.v
rtl/bm/wts_bm_read_held.v
rtl/bm/wts_bm_read_open.v
rtl/bm/wts_bm_release.v
rtl/bm/wts_bm_repl.v
rtl/bm/wts_bm_write.v
rtl/qm/wts_qm.v
rtl/tas/wts_tas.v
rtl/tas/wts_tas_cbs.v
rtl/tas/wts_tas_div.v
rtl/tas/wts_tas_gcl.v
rtl/tas/wts_tas_gen.v
rtl/tas/wts_tas_guard.v
rtl/tas/wts_tas_hold.v
rtl/tas/wts_tas_start.v
rtl/tas/wts_tas_sdu.v
rtl/tas/wts_tas_wire.v
rtl/tas/wts_tas_track.v
rtl/tas/wts_tas_regs.v
rtl/tas/wts_tas_scan.v
rtl/tas/wts_tas_offset.v
rtl/tas/wts_tas_sel.v
rtl/pre/wts_pre.v
rtl/tx/wts_tx.v
rtl/tx/wts_tx_edit.v
rtl/tx/wts_tx_bank.v
rtl/tx/wts_tx_store.v
rtl/tx/wts_tx_rec.v
rtl/tx/wts_tx_stream.v
rtl/tx/wts_tx_ts.v
rtl/csr/wts_csr.v
rtl/csr/wts_csr_axil.v
rtl/csr/wts_csr_bus.v
rtl/csr/wts_csr_pend.v
rtl/csr/wts_csr_evq.v
rtl/csr/wts_csr_counter.v
rtl/csr/wts_csr_regs.v
rtl/csr/wts_csr_stat.v
rtl/csr/wts_csr_tbl.v
rtl/wts_top.v
