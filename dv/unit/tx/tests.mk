# Egress unit tests

TX_SRCS := rtl/common/wts_fifo.v rtl/common/wts_rr_arb.v \
  rtl/ptp/wts_ptp_time_add.v rtl/common/wts_ram_1r1w.v rtl/common/wts_fifo_ram.v \
  rtl/tx/wts_tx_edit.v rtl/tx/wts_tx_bank.v rtl/tx/wts_tx_store.v rtl/tx/wts_tx_rec.v rtl/tx/wts_tx_stream.v rtl/tx/wts_tx_ts.v rtl/tx/wts_tx.v \
  dv/checkers/wts_fifo_chk.sv dv/checkers/wts_rr_arb_chk.sv \
  dv/checkers/wts_fifo_ram_chk.sv dv/checkers/wts_ram_1r1w_chk.sv \
  dv/checkers/wts_tx_chk.sv dv/checkers/wts_tx_bank_chk.sv dv/checkers/wts_tx_rec_chk.sv dv/checkers/wts_tx_stream_chk.sv dv/checkers/wts_tx_edit_chk.sv \
  dv/unit/tx/tb_wts_tx.sv

# Interleaved streams, every edit, random MAC readiness
WTS_TESTS += tx_edit
tx_edit_TOP := tb_wts_tx
tx_edit_SRCS := $(TX_SRCS)
tx_edit_BUILD := tx_unit
tx_edit_FLAGS := dv/unit/tx/waivers.vlt
tx_edit_ARGS := +seed=1

# Same traffic with the read port idle a third of the time
WTS_TESTS += tx_edit_sparse
tx_edit_sparse_TOP := tb_wts_tx
tx_edit_sparse_SRCS := $(TX_SRCS)
tx_edit_sparse_BUILD := tx_unit
tx_edit_sparse_FLAGS := dv/unit/tx/waivers.vlt
tx_edit_sparse_ARGS := +seed=2 +idle=30

# Per-port resets in mid-traffic
WTS_TESTS += tx_port_reset
tx_port_reset_TOP := tb_wts_tx
tx_port_reset_SRCS := $(TX_SRCS)
tx_port_reset_BUILD := tx_unit
tx_port_reset_FLAGS := dv/unit/tx/waivers.vlt
tx_port_reset_ARGS := +seed=3 +reset_test

# Same resets, with the discard events counted against the copies lost
WTS_TESTS += tx_port_reset_discards
tx_port_reset_discards_TOP := tb_wts_tx
tx_port_reset_discards_SRCS := $(TX_SRCS)
tx_port_reset_discards_BUILD := tx_unit
tx_port_reset_discards_FLAGS := dv/unit/tx/waivers.vlt
tx_port_reset_discards_ARGS := +seed=3 +reset_test +discard_test

# Full build, twelve ports
WTS_TESTS += tx_edit_full
tx_edit_full_TOP := tb_wts_tx
tx_edit_full_SRCS := $(TX_SRCS)
tx_edit_full_FLAGS := dv/unit/tx/waivers.vlt -GNUM_PORTS=12 -GFRAMES_PER_STREAM=30
tx_edit_full_ARGS := +seed=4

# Read stalls in mid-frame end frames early with the error word
WTS_TESTS += tx_underrun
tx_underrun_TOP := tb_wts_tx
tx_underrun_SRCS := $(TX_SRCS)
tx_underrun_BUILD := tx_unit
tx_underrun_FLAGS := dv/unit/tx/waivers.vlt
tx_underrun_ARGS := +seed=5 +starve_test +tx_allow_underrun

# One-step correction and two-step records, MAC ready every cycle
WTS_TESTS += tx_ptp_back_to_back
tx_ptp_back_to_back_TOP := tb_wts_tx
tx_ptp_back_to_back_SRCS := $(TX_SRCS)
tx_ptp_back_to_back_BUILD := tx_unit
tx_ptp_back_to_back_FLAGS := dv/unit/tx/waivers.vlt
tx_ptp_back_to_back_ARGS := +seed=6 +ptp_test +back_to_back +frames=250

# One-step correction and two-step records, random MAC readiness
WTS_TESTS += tx_ptp_random
tx_ptp_random_TOP := tb_wts_tx
tx_ptp_random_SRCS := $(TX_SRCS)
tx_ptp_random_BUILD := tx_unit
tx_ptp_random_FLAGS := dv/unit/tx/waivers.vlt
tx_ptp_random_ARGS := +seed=7 +ptp_test +frames=200

# One-step and two-step on the full build, twelve ports
WTS_TESTS += tx_ptp_full
tx_ptp_full_TOP := tb_wts_tx
tx_ptp_full_SRCS := $(TX_SRCS)
tx_ptp_full_BUILD := tx_edit_full
tx_ptp_full_FLAGS := dv/unit/tx/waivers.vlt -GNUM_PORTS=12 -GFRAMES_PER_STREAM=30
tx_ptp_full_ARGS := +seed=8 +ptp_test +frames=60

# Held express frames released or discarded, as the prefetch uses them
WTS_TESTS += tx_held
tx_held_TOP := tb_wts_tx
tx_held_SRCS := $(TX_SRCS)
tx_held_BUILD := tx_unit
tx_held_FLAGS := dv/unit/tx/waivers.vlt
tx_held_ARGS := +seed=9 +hold_test +frames=40

# Copies of one frame read once for several streams, every edit, random MAC
# readiness
WTS_TESTS += tx_group
tx_group_TOP := tb_wts_tx
tx_group_SRCS := $(TX_SRCS)
tx_group_BUILD := tx_unit
tx_group_FLAGS := dv/unit/tx/waivers.vlt
tx_group_ARGS := +seed=10 +group_test +frames=40

# The same with one-step corrections and two-step records per port
WTS_TESTS += tx_group_ptp
tx_group_ptp_TOP := tb_wts_tx
tx_group_ptp_SRCS := $(TX_SRCS)
tx_group_ptp_BUILD := tx_unit
tx_group_ptp_FLAGS := dv/unit/tx/waivers.vlt
tx_group_ptp_ARGS := +seed=11 +group_test +ptp_test +frames=40

# Twelve ports, copies read once for up to 24 streams
WTS_TESTS += tx_group_full
tx_group_full_TOP := tb_wts_tx
tx_group_full_SRCS := $(TX_SRCS)
tx_group_full_BUILD := tx_edit_full
tx_group_full_FLAGS := dv/unit/tx/waivers.vlt -GNUM_PORTS=12 -GFRAMES_PER_STREAM=30
tx_group_full_ARGS := +seed=12 +group_test

# A held frame in a port reset gives no discard event
WTS_TESTS += tx_held_reset
tx_held_reset_TOP := tb_wts_tx
tx_held_reset_SRCS := $(TX_SRCS)
tx_held_reset_BUILD := tx_unit
tx_held_reset_FLAGS := dv/unit/tx/waivers.vlt
tx_held_reset_ARGS := +seed=13 +held_reset_test +frames=40

# A held frame whose first beat a reset request drops in the edit pipeline
# gives no discard event
WTS_TESTS += tx_held_drop
tx_held_drop_TOP := tb_wts_tx
tx_held_drop_SRCS := $(TX_SRCS)
tx_held_drop_BUILD := tx_unit
tx_held_drop_FLAGS := dv/unit/tx/waivers.vlt
tx_held_drop_ARGS := +seed=27 +held_drop_test +frames=40

# Copies whose first beat edits leave in the edit state when their port
# enters reset
WTS_TESTS += tx_port_reset_lagged
tx_port_reset_lagged_TOP := tb_wts_tx
tx_port_reset_lagged_SRCS := $(TX_SRCS)
tx_port_reset_lagged_BUILD := tx_unit
tx_port_reset_lagged_FLAGS := dv/unit/tx/waivers.vlt
tx_port_reset_lagged_ARGS := +seed=202 +reset_test +discard_test

# A reset request of a few cycles while the MAC stalls in mid-frame
WTS_TESTS += tx_reset_pulse
tx_reset_pulse_TOP := tb_wts_tx
tx_reset_pulse_SRCS := $(TX_SRCS)
tx_reset_pulse_BUILD := tx_unit
tx_reset_pulse_FLAGS := dv/unit/tx/waivers.vlt
tx_reset_pulse_ARGS := +seed=14 +pulse_test +pulse=6 +frames=0

# The same with a request of one cycle
WTS_TESTS += tx_reset_pulse_short
tx_reset_pulse_short_TOP := tb_wts_tx
tx_reset_pulse_short_SRCS := $(TX_SRCS)
tx_reset_pulse_short_BUILD := tx_unit
tx_reset_pulse_short_FLAGS := dv/unit/tx/waivers.vlt
tx_reset_pulse_short_ARGS := +seed=15 +pulse_test +pulse=1 +frames=0

# Beat store alone: random writes for one to every stream, reads in random
# order and urgency, entries freed after their last reader
TX_STORE_SRCS := rtl/common/wts_rr_arb.v rtl/common/wts_ram_1r1w.v rtl/tx/wts_tx_bank.v rtl/tx/wts_tx_store.v \
  dv/checkers/wts_rr_arb_chk.sv dv/checkers/wts_ram_1r1w_chk.sv dv/checkers/wts_tx_bank_chk.sv \
  dv/unit/tx/tb_wts_tx_store.sv

WTS_TESTS += tx_store
tx_store_TOP := tb_wts_tx_store
tx_store_SRCS := $(TX_STORE_SRCS)
tx_store_FLAGS := dv/unit/tx/waivers.vlt
tx_store_ARGS := +seed=1

# The same at full size, 24 streams
WTS_TESTS += tx_store_full
tx_store_full_TOP := tb_wts_tx_store
tx_store_full_SRCS := $(TX_STORE_SRCS)
tx_store_full_FLAGS := dv/unit/tx/waivers.vlt -GNUM_PORTS=12
tx_store_full_ARGS := +seed=2
