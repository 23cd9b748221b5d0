WTS_PTP_UNIT_SRCS := rtl/common/wts_sync.v rtl/ptp/wts_ptp_pps.v rtl/ptp/wts_ptp.v dv/checkers/wts_ptp_chk.sv \
  dv/unit/ptp/tb_wts_ptp.sv

WTS_TESTS += ptp_unit
ptp_unit_TOP := tb_wts_ptp
ptp_unit_SRCS := $(WTS_PTP_UNIT_SRCS)
ptp_unit_FLAGS := -Wno-UNUSEDPARAM
ptp_unit_ARGS := +seed=1

WTS_TESTS += ptp_unit_seed2
ptp_unit_seed2_TOP := tb_wts_ptp
ptp_unit_seed2_SRCS := $(WTS_PTP_UNIT_SRCS)
ptp_unit_seed2_FLAGS := -Wno-UNUSEDPARAM
ptp_unit_seed2_BUILD := ptp_unit
ptp_unit_seed2_ARGS := +seed=2
