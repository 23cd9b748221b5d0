BM_RTL := rtl/common/wts_ram_1r1w.v rtl/common/wts_fifo.v rtl/common/wts_fifo_ram.v \
  rtl/common/wts_rr_arb.v rtl/bm/wts_bm_free.v rtl/bm/wts_bm_write.v rtl/bm/wts_bm_admit.v \
  rtl/bm/wts_bm_repl.v rtl/bm/wts_bm_read.v rtl/bm/wts_bm_read_beat.v \
  rtl/bm/wts_bm_read_group.v rtl/bm/wts_bm_read_held.v rtl/bm/wts_bm_read_open.v \
  rtl/bm/wts_bm_release.v rtl/bm/wts_bm_drop.v \
  rtl/bm/wts_bm.v
BM_CHECKERS := dv/checkers/wts_fifo_chk.sv dv/checkers/wts_fifo_ram_chk.sv \
  dv/checkers/wts_ram_1r1w_chk.sv dv/checkers/wts_rr_arb_chk.sv dv/checkers/wts_bm_chk.sv \
  dv/checkers/wts_bm_admit_chk.sv dv/checkers/wts_bm_free_chk.sv \
  dv/checkers/wts_bm_open_chk.sv dv/checkers/wts_bm_cells_chk.sv
BM_SRCS := $(BM_RTL) $(BM_CHECKERS) dv/unit/bm/tb_wts_bm.sv

# The shared include files declare every field of the design and each module
# reads only the ones it needs, so unused include parameters are not reported
BM_LAYOUT_FLAGS := -Wno-UNUSEDPARAM -GNUM_PORTS=4 -GNUM_CELLS=1024

WTS_TESTS += bm_lifecycle
bm_lifecycle_TOP := tb_wts_bm
bm_lifecycle_SRCS := $(BM_SRCS)
bm_lifecycle_FLAGS := $(BM_LAYOUT_FLAGS)
bm_lifecycle_BUILD := bm_layout
bm_lifecycle_ARGS := +seed=1 +test=lifecycle

WTS_TESTS += bm_random
bm_random_TOP := tb_wts_bm
bm_random_SRCS := $(BM_SRCS)
bm_random_FLAGS := $(BM_LAYOUT_FLAGS)
bm_random_BUILD := bm_layout
bm_random_ARGS := +seed=2 +test=random

WTS_TESTS += bm_multicast
bm_multicast_TOP := tb_wts_bm
bm_multicast_SRCS := $(BM_SRCS)
bm_multicast_FLAGS := $(BM_LAYOUT_FLAGS)
bm_multicast_BUILD := bm_layout
bm_multicast_ARGS := +seed=3 +test=multicast

WTS_TESTS += bm_flush
bm_flush_TOP := tb_wts_bm
bm_flush_SRCS := $(BM_SRCS)
bm_flush_FLAGS := $(BM_LAYOUT_FLAGS)
bm_flush_BUILD := bm_layout
bm_flush_ARGS := +seed=4 +test=flush

WTS_TESTS += bm_admission
bm_admission_TOP := tb_wts_bm
bm_admission_SRCS := $(BM_SRCS)
bm_admission_FLAGS := -Wno-UNUSEDPARAM -GNUM_PORTS=4 -GNUM_CELLS=256
bm_admission_ARGS := +seed=5 +test=admission

WTS_TESTS += bm_ct_unicast
bm_ct_unicast_TOP := tb_wts_bm
bm_ct_unicast_SRCS := $(BM_SRCS)
bm_ct_unicast_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_unicast_BUILD := bm_layout
bm_ct_unicast_ARGS := +seed=6 +test=ct_unicast

WTS_TESTS += bm_ct_multicast
bm_ct_multicast_TOP := tb_wts_bm
bm_ct_multicast_SRCS := $(BM_SRCS)
bm_ct_multicast_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_multicast_BUILD := bm_layout
bm_ct_multicast_ARGS := +seed=7 +test=ct_multicast

WTS_TESTS += bm_ct_bad
bm_ct_bad_TOP := tb_wts_bm
bm_ct_bad_SRCS := $(BM_SRCS)
bm_ct_bad_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_bad_BUILD := bm_layout
bm_ct_bad_ARGS := +seed=8 +test=ct_bad

WTS_TESTS += bm_ct_rule
bm_ct_rule_TOP := tb_wts_bm
bm_ct_rule_SRCS := $(BM_SRCS)
bm_ct_rule_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_rule_BUILD := bm_layout
bm_ct_rule_ARGS := +seed=9 +test=ct_rule

WTS_TESTS += bm_ct_mixed
bm_ct_mixed_TOP := tb_wts_bm
bm_ct_mixed_SRCS := $(BM_SRCS)
bm_ct_mixed_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_mixed_BUILD := bm_layout
bm_ct_mixed_ARGS := +seed=10 +test=ct_mixed

# Twelve ports for the aligned-frame case, with a small buffer
WTS_TESTS += bm_ct_r4
bm_ct_r4_TOP := tb_wts_bm
bm_ct_r4_SRCS := $(BM_SRCS)
bm_ct_r4_FLAGS := -Wno-UNUSEDPARAM -GNUM_PORTS=12 -GNUM_CELLS=1024
bm_ct_r4_ARGS := +seed=11 +test=ct_r4

# Scheduled copies while bulk to held ports fills the shared pool
WTS_TESTS += bm_headroom
bm_headroom_TOP := tb_wts_bm
bm_headroom_SRCS := $(BM_SRCS)
bm_headroom_FLAGS := $(BM_LAYOUT_FLAGS)
bm_headroom_BUILD := bm_layout
bm_headroom_ARGS := +seed=12 +test=headroom

# Cut-through multicast with bad frames and dropped copies
WTS_TESTS += bm_ct_charges
bm_ct_charges_TOP := tb_wts_bm
bm_ct_charges_SRCS := $(BM_SRCS)
bm_ct_charges_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_charges_BUILD := bm_layout
bm_ct_charges_ARGS := +seed=13 +test=ct_charges

# Free cells used up while decisions wait, and a frame cut at its reservation
WTS_TESTS += bm_buffer_full
bm_buffer_full_TOP := tb_wts_bm
bm_buffer_full_SRCS := $(BM_SRCS)
bm_buffer_full_FLAGS := -Wno-UNUSEDPARAM -GNUM_PORTS=4 -GNUM_CELLS=256
bm_buffer_full_BUILD := bm_admission
bm_buffer_full_ARGS := +seed=14 +test=buffer_full

# Cut-through multicast to idle streams, copies opened at the decision and
# read once for all of them
WTS_TESTS += bm_ct_group
bm_ct_group_TOP := tb_wts_bm
bm_ct_group_SRCS := $(BM_SRCS)
bm_ct_group_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_group_BUILD := bm_layout
bm_ct_group_ARGS := +seed=15 +test=ct_group

# Cut-through multicast with no copy opened ahead: copies dequeued apart
# meet at their writer's next beat and share the reads from there
WTS_TESTS += bm_ct_solo
bm_ct_solo_TOP := tb_wts_bm
bm_ct_solo_SRCS := $(BM_SRCS)
bm_ct_solo_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_solo_BUILD := bm_layout
bm_ct_solo_ARGS := +seed=16 +test=ct_solo

WTS_TESTS += bm_ct_flush
bm_ct_flush_TOP := tb_wts_bm
bm_ct_flush_SRCS := $(BM_SRCS)
bm_ct_flush_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_flush_BUILD := bm_layout
bm_ct_flush_ARGS := +seed=21 +test=ct_flush

WTS_TESTS += bm_ct_cut
bm_ct_cut_TOP := tb_wts_bm
bm_ct_cut_SRCS := $(BM_SRCS)
bm_ct_cut_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_cut_BUILD := bm_layout
bm_ct_cut_ARGS := +seed=22 +test=ct_cut

WTS_TESTS += bm_ct_abort
bm_ct_abort_TOP := tb_wts_bm
bm_ct_abort_SRCS := $(BM_SRCS)
bm_ct_abort_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_abort_BUILD := bm_layout
bm_ct_abort_ARGS := +seed=23 +test=ct_abort

# Class map changes at every offset around the open and the dequeue of a
# cut-through copy, with no traffic after it
WTS_TESTS += bm_ct_map
bm_ct_map_TOP := tb_wts_bm
bm_ct_map_SRCS := $(BM_SRCS)
bm_ct_map_FLAGS := $(BM_LAYOUT_FLAGS)
bm_ct_map_BUILD := bm_layout
bm_ct_map_ARGS := +seed=24 +test=ct_map

# An express prefetch whose choice changes around its release, at every
# offset, before the dequeue
WTS_TESTS += bm_pf_window
bm_pf_window_TOP := tb_wts_bm
bm_pf_window_SRCS := $(BM_SRCS)
bm_pf_window_FLAGS := $(BM_LAYOUT_FLAGS)
bm_pf_window_BUILD := bm_layout
bm_pf_window_ARGS := +seed=25 +test=pf_window

# Reset requests withdrawn while an express prefetch or an opened cut-through
# copy is held, the copy dequeued after the request
WTS_TESTS += bm_held_reset
bm_held_reset_TOP := tb_wts_bm
bm_held_reset_SRCS := $(BM_SRCS)
bm_held_reset_FLAGS := $(BM_LAYOUT_FLAGS)
bm_held_reset_BUILD := bm_layout
bm_held_reset_ARGS := +seed=26 +test=held_reset

# Reset requests withdrawn while an express prefetch or an opened cut-through
# copy is held, or while a cut-through copy is committed, the copy held again
# before its dequeue
WTS_TESTS += bm_held_again
bm_held_again_TOP := tb_wts_bm
bm_held_again_SRCS := $(BM_SRCS)
bm_held_again_FLAGS := $(BM_LAYOUT_FLAGS)
bm_held_again_BUILD := bm_layout
bm_held_again_ARGS := +seed=27 +test=held_again

# A cut-through express copy committed while its stream is busy, then
# prefetched once the stream is idle, retired or still being written, at
# 10, 5 and 2.5 Gb/s
WTS_TESTS += bm_pf_ct
bm_pf_ct_TOP := tb_wts_bm
bm_pf_ct_SRCS := $(BM_SRCS)
bm_pf_ct_FLAGS := $(BM_LAYOUT_FLAGS)
bm_pf_ct_BUILD := bm_layout
bm_pf_ct_ARGS := +seed=28 +test=pf_ct

# A released express prefetch, stored or cut through, whose port gets a
# reset request around the release, dequeued in the reset or before it
WTS_TESTS += bm_released_reset
bm_released_reset_TOP := tb_wts_bm
bm_released_reset_SRCS := $(BM_SRCS)
bm_released_reset_FLAGS := $(BM_LAYOUT_FLAGS)
bm_released_reset_BUILD := bm_layout
bm_released_reset_ARGS := +seed=29 +test=released_reset
