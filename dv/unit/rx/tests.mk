WTS_RX_UNIT_SRCS := rtl/common/wts_rr_arb.v rtl/common/wts_fifo.v rtl/common/wts_ram_1r1w.v \
  rtl/ptp/wts_ptp_time_add.v rtl/rx/wts_rx_stamp.v rtl/rx/wts_rx_stream.v rtl/rx/wts_rx_write.v \
  rtl/rx/wts_rx_arb.v rtl/rx/wts_rx.v \
  dv/checkers/wts_rx_chk.sv dv/checkers/wts_rx_arb_chk.sv dv/checkers/wts_rx_stream_chk.sv \
  dv/checkers/wts_rx_write_chk.sv dv/checkers/wts_ram_1r1w_chk.sv dv/unit/rx/tb_wts_rx.sv

WTS_TESTS += rx_unit
rx_unit_TOP := tb_wts_rx
rx_unit_SRCS := $(WTS_RX_UNIT_SRCS)
rx_unit_ARGS := +seed=1

WTS_TESTS += rx_unit_seed2
rx_unit_seed2_TOP := tb_wts_rx
rx_unit_seed2_SRCS := $(WTS_RX_UNIT_SRCS)
rx_unit_seed2_BUILD := rx_unit
rx_unit_seed2_ARGS := +seed=2
rx_unit_FLAGS := -Wno-UNUSEDPARAM
rx_unit_seed2_FLAGS := -Wno-UNUSEDPARAM
