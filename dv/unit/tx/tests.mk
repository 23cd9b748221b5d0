# Egress unit tests

TX_SRCS := rtl/common/wts_fifo.v rtl/common/wts_rr_arb.v \
  rtl/tx/wts_tx_edit.v rtl/tx/wts_tx_stream.v rtl/tx/wts_tx.v \
  dv/checkers/wts_fifo_chk.sv dv/checkers/wts_rr_arb_chk.sv \
  dv/checkers/wts_tx_chk.sv dv/checkers/wts_tx_stream_chk.sv \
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
tx_underrun_ARGS := +seed=5 +starve_test
