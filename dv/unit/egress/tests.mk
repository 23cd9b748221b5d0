EGRESS_SRCS := rtl/common/wts_rr_arb.v rtl/common/wts_fifo_ram.v rtl/common/wts_ram_1r1w.v \
  rtl/common/wts_ram_1rw.v \
  rtl/qm/wts_qm.v rtl/tas/wts_tas.v rtl/tas/wts_tas_sel.v rtl/tas/wts_tas_cbs.v \
  rtl/tas/wts_tas_regs.v rtl/tas/wts_tas_gcl.v rtl/tas/wts_tas_gen.v rtl/tas/wts_tas_scan.v rtl/tas/wts_tas_offset.v rtl/tas/wts_tas_hold.v rtl/tas/wts_tas_track.v \
  rtl/tas/wts_tas_guard.v rtl/tas/wts_tas_start.v rtl/tas/wts_tas_sdu.v rtl/tas/wts_tas_wire.v \
  rtl/tas/wts_tas_div.v \
  rtl/pre/wts_pre.v \
  dv/checkers/wts_rr_arb_chk.sv dv/checkers/wts_fifo_ram_chk.sv dv/checkers/wts_ram_1r1w_chk.sv \
  dv/checkers/wts_qm_chk.sv dv/checkers/wts_qm_order_chk.sv dv/checkers/wts_tas_sel_chk.sv dv/checkers/wts_pre_chk.sv \
  dv/checkers/wts_tas_gcl_chk.sv dv/checkers/wts_tas_close_chk.sv dv/checkers/wts_tas_track_chk.sv \
  dv/checkers/wts_tas_gen_chk.sv dv/checkers/wts_tas_chk.sv dv/checkers/wts_tas_start_chk.sv \
  dv/unit/egress/tb_wts_egress.sv

WTS_TESTS += egress_queues
egress_queues_TOP := tb_wts_egress
egress_queues_SRCS := $(EGRESS_SRCS)
egress_queues_ARGS := +seed=1
# The egress benches simulate for minutes, so they build optimized
egress_queues_OPT := -O1

WTS_TESTS += egress_queues_seed2
egress_queues_seed2_TOP := tb_wts_egress
egress_queues_seed2_SRCS := $(EGRESS_SRCS)
egress_queues_seed2_BUILD := egress_queues
egress_queues_seed2_ARGS := +seed=2

WTS_TESTS += egress_queues_full
egress_queues_full_TOP := tb_wts_egress
egress_queues_full_SRCS := $(EGRESS_SRCS)
egress_queues_full_FLAGS := -GNUM_PORTS=12 -GNUM_CELLS=512
egress_queues_full_ARGS := +seed=3
egress_queues_full_OPT := -O1

# Class 7 opens on all twelve ports in one cycle during preemptable frames
WTS_TESTS += egress_express_all
egress_express_all_TOP := tb_wts_egress
egress_express_all_SRCS := $(EGRESS_SRCS)
egress_express_all_FLAGS := -GNUM_PORTS=12 -GNUM_CELLS=512
egress_express_all_BUILD := egress_queues_full
egress_express_all_ARGS := +seed=4 +express_test

# Back-to-back express frames with and without a running gate list
WTS_TESTS += egress_express_gap
egress_express_gap_TOP := tb_wts_egress
egress_express_gap_SRCS := $(EGRESS_SRCS)
egress_express_gap_BUILD := egress_queues
egress_express_gap_ARGS := +seed=5 +gap_test

# An express frame ready after its latest start waits for its next opening
WTS_TESTS += egress_late_start
egress_late_start_TOP := tb_wts_egress
egress_late_start_SRCS := $(EGRESS_SRCS)
egress_late_start_BUILD := egress_queues
egress_late_start_ARGS := +seed=6 +late_test

# Express frames under a MAC that takes its 8-word burst ahead of the line end
# on the line before their gate closes
WTS_TESTS += egress_mac_burst
egress_mac_burst_TOP := tb_wts_egress
egress_mac_burst_SRCS := $(EGRESS_SRCS)
egress_mac_burst_BUILD := egress_queues
egress_mac_burst_ARGS := +seed=11 +burst_test

# Preemptable frames granted before their gate closes wait for it to open
WTS_TESTS += egress_pmac_gate
egress_pmac_gate_TOP := tb_wts_egress
egress_pmac_gate_SRCS := $(EGRESS_SRCS)
egress_pmac_gate_BUILD := egress_queues
egress_pmac_gate_ARGS := +seed=7 +pmac_gate_test

# Frames above a lowered maximum SDU are discarded behind closed gates and
# counted as overruns, on both streams
WTS_TESTS += egress_overrun
egress_overrun_TOP := tb_wts_egress
egress_overrun_SRCS := $(EGRESS_SRCS)
egress_overrun_BUILD := egress_queues
egress_overrun_ARGS := +seed=8 +overrun_test

# The class map changes while a preemptable frame is on the MAC, just before
# an express gate opens
WTS_TESTS += egress_map_change
egress_map_change_TOP := tb_wts_egress
egress_map_change_SRCS := $(EGRESS_SRCS)
egress_map_change_BUILD := egress_queues
egress_map_change_ARGS := +seed=9 +map_change_test

# Preemptable frames released from 6 cycles before to 2 after their gate closes
WTS_TESTS += egress_pmac_close
egress_pmac_close_TOP := tb_wts_egress
egress_pmac_close_SRCS := $(EGRESS_SRCS)
egress_pmac_close_BUILD := egress_queues
egress_pmac_close_ARGS := +seed=10 +pmac_close_test

# Heads longer than every window of their class are discarded and counted
WTS_TESTS += egress_window_short
egress_window_short_TOP := tb_wts_egress
egress_window_short_SRCS := $(EGRESS_SRCS)
egress_window_short_BUILD := egress_queues
egress_window_short_ARGS := +seed=11 +window_short_test

# A window across the cycle end carries a head that neither half fits
WTS_TESTS += egress_window_wrap
egress_window_wrap_TOP := tb_wts_egress
egress_window_wrap_SRCS := $(EGRESS_SRCS)
egress_window_wrap_BUILD := egress_queues
egress_window_wrap_ARGS := +seed=12 +window_wrap_test

# A late frame that fits no window of a list installed after its decision is
# dropped by the start control
WTS_TESTS += egress_window_late
egress_window_late_TOP := tb_wts_egress
egress_window_late_SRCS := $(EGRESS_SRCS)
egress_window_late_BUILD := egress_queues
egress_window_late_ARGS := +seed=13 +window_late_test

# The maximum SDU falls under a prefetched express head at every cycle offset
# around its request
WTS_TESTS += egress_discard_offsets
egress_discard_offsets_TOP := tb_wts_egress
egress_discard_offsets_SRCS := $(EGRESS_SRCS)
egress_discard_offsets_BUILD := egress_queues
egress_discard_offsets_ARGS := +seed=14 +discard_offset_test
