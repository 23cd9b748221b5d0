HDR_SRCS := rtl/common/wts_ram_1rw.v rtl/common/wts_ram_1r1w.v \
  rtl/prs/wts_prs_hash.v rtl/prs/wts_prs_sid.v rtl/prs/wts_prs.v \
  rtl/psfp/wts_psfp_filter.v rtl/psfp/wts_psfp_gate.v rtl/psfp/wts_psfp_gate_regs.v \
  rtl/psfp/wts_psfp_gate_store.v rtl/psfp/wts_psfp_gate_time.v rtl/psfp/wts_psfp_meter.v \
  rtl/psfp/wts_psfp.v \
  rtl/common/wts_fifo.v rtl/frer/wts_frer_gen.v rtl/frer/wts_frer_dec.v \
  rtl/frer/wts_frer_rcv_alg.v rtl/frer/wts_frer_rcv.v rtl/frer/wts_frer_stat.v rtl/frer/wts_frer.v \
  dv/checkers/wts_prs_chk.sv dv/checkers/wts_psfp_chk.sv dv/checkers/wts_psfp_gate_chk.sv \
  dv/checkers/wts_psfp_meter_chk.sv dv/checkers/wts_frer_chk.sv \
  dv/checkers/wts_frer_rcv_chk.sv \
  dv/unit/hdr/tb_hdr_pkg.sv dv/unit/hdr/tb_hdr_fdb.sv dv/unit/hdr/tb_wts_hdr.sv
HDR_FLAGS := --x-assign unique --x-initial unique

WTS_TESTS += hdr_parse
hdr_parse_TOP := tb_wts_hdr
hdr_parse_SRCS := $(HDR_SRCS)
hdr_parse_FLAGS := $(HDR_FLAGS)
hdr_parse_BUILD := hdr
hdr_parse_ARGS := +seed=1 +test=parse +verilator+rand+reset+2 +verilator+seed+1

WTS_TESTS += hdr_sid
hdr_sid_TOP := tb_wts_hdr
hdr_sid_SRCS := $(HDR_SRCS)
hdr_sid_FLAGS := $(HDR_FLAGS)
hdr_sid_BUILD := hdr
hdr_sid_ARGS := +seed=2 +test=sid +verilator+rand+reset+2 +verilator+seed+2

WTS_TESTS += hdr_sid_bound
hdr_sid_bound_TOP := tb_wts_hdr
hdr_sid_bound_SRCS := $(HDR_SRCS)
hdr_sid_bound_FLAGS := $(HDR_FLAGS)
hdr_sid_bound_BUILD := hdr
hdr_sid_bound_ARGS := +seed=8 +test=sid_bound +verilator+rand+reset+2 +verilator+seed+8

WTS_TESTS += hdr_psfp
hdr_psfp_TOP := tb_wts_hdr
hdr_psfp_SRCS := $(HDR_SRCS)
hdr_psfp_FLAGS := $(HDR_FLAGS)
hdr_psfp_BUILD := hdr
hdr_psfp_ARGS := +seed=3 +test=psfp +verilator+rand+reset+2 +verilator+seed+3

WTS_TESTS += hdr_frer
hdr_frer_TOP := tb_wts_hdr
hdr_frer_SRCS := $(HDR_SRCS)
hdr_frer_FLAGS := $(HDR_FLAGS)
hdr_frer_BUILD := hdr
hdr_frer_ARGS := +seed=4 +test=frer +verilator+rand+reset+2 +verilator+seed+4

WTS_TESTS += hdr_reset
hdr_reset_TOP := tb_wts_hdr
hdr_reset_SRCS := $(HDR_SRCS)
hdr_reset_FLAGS := $(HDR_FLAGS)
hdr_reset_BUILD := hdr
hdr_reset_ARGS := +seed=5 +test=reset +verilator+rand+reset+2 +verilator+seed+5

WTS_TESTS += hdr_frer_rcv
hdr_frer_rcv_TOP := tb_wts_hdr
hdr_frer_rcv_SRCS := $(HDR_SRCS)
hdr_frer_rcv_FLAGS := $(HDR_FLAGS)
hdr_frer_rcv_BUILD := hdr
hdr_frer_rcv_ARGS := +seed=6 +test=frer_rcv +verilator+rand+reset+2 +verilator+seed+6

WTS_TESTS += hdr_frer_wrap
hdr_frer_wrap_TOP := tb_wts_hdr
hdr_frer_wrap_SRCS := $(HDR_SRCS)
hdr_frer_wrap_FLAGS := $(HDR_FLAGS)
hdr_frer_wrap_BUILD := hdr
hdr_frer_wrap_ARGS := +seed=7 +test=frer_wrap +verilator+rand+reset+2 +verilator+seed+7

WTS_TESTS += hdr_frer_latent
hdr_frer_latent_TOP := tb_wts_hdr
hdr_frer_latent_SRCS := $(HDR_SRCS)
hdr_frer_latent_FLAGS := $(HDR_FLAGS)
hdr_frer_latent_BUILD := hdr
hdr_frer_latent_ARGS := +seed=8 +test=frer_latent +verilator+rand+reset+2 +verilator+seed+8

WTS_TESTS += hdr_frer_wrap_lengths
hdr_frer_wrap_lengths_TOP := tb_wts_hdr
hdr_frer_wrap_lengths_SRCS := $(HDR_SRCS)
hdr_frer_wrap_lengths_FLAGS := $(HDR_FLAGS)
hdr_frer_wrap_lengths_BUILD := hdr
hdr_frer_wrap_lengths_ARGS := +seed=9 +test=frer_wrap_lengths +verilator+rand+reset+2 +verilator+seed+9

PSFP_SRCS := rtl/common/wts_ram_1rw.v rtl/common/wts_ram_1r1w.v \
  rtl/psfp/wts_psfp_filter.v rtl/psfp/wts_psfp_gate.v rtl/psfp/wts_psfp_gate_regs.v \
  rtl/psfp/wts_psfp_gate_store.v rtl/psfp/wts_psfp_gate_time.v rtl/psfp/wts_psfp_meter.v \
  rtl/psfp/wts_psfp.v \
  dv/checkers/wts_psfp_chk.sv dv/checkers/wts_psfp_gate_chk.sv dv/checkers/wts_psfp_meter_chk.sv \
  dv/unit/hdr/tb_wts_psfp.sv

WTS_TESTS += hdr_sgate
hdr_sgate_TOP := tb_wts_psfp
hdr_sgate_SRCS := $(PSFP_SRCS)
hdr_sgate_FLAGS := $(HDR_FLAGS)
hdr_sgate_BUILD := hdr_psfp_unit
hdr_sgate_ARGS := +seed=11 +test=sgate +verilator+rand+reset+2 +verilator+seed+11

WTS_TESTS += hdr_sgate_far
hdr_sgate_far_TOP := tb_wts_psfp
hdr_sgate_far_SRCS := $(PSFP_SRCS)
hdr_sgate_far_FLAGS := $(HDR_FLAGS)
hdr_sgate_far_BUILD := hdr_psfp_unit
hdr_sgate_far_ARGS := +seed=13 +test=sgate_far +verilator+rand+reset+2 +verilator+seed+13

WTS_TESTS += hdr_sgate_steps
hdr_sgate_steps_TOP := tb_wts_psfp
hdr_sgate_steps_SRCS := $(PSFP_SRCS)
hdr_sgate_steps_FLAGS := $(HDR_FLAGS)
hdr_sgate_steps_BUILD := hdr_psfp_unit
hdr_sgate_steps_ARGS := +seed=14 +test=sgate_steps +verilator+rand+reset+2 +verilator+seed+14

WTS_TESTS += hdr_meter
hdr_meter_TOP := tb_wts_psfp
hdr_meter_SRCS := $(PSFP_SRCS)
hdr_meter_FLAGS := $(HDR_FLAGS)
hdr_meter_BUILD := hdr_psfp_unit
hdr_meter_ARGS := +seed=12 +test=meter +verilator+rand+reset+2 +verilator+seed+12

# Recovery event flood through the statistics merge into the FRER counters,
# with each FRER engine read back to back in turn
FRER_STAT_SRCS := rtl/common/wts_fifo.v rtl/common/wts_ram_1r1w.v rtl/frer/wts_frer_stat.v \
  rtl/csr/wts_csr_pend.v rtl/csr/wts_csr_evq.v rtl/csr/wts_csr_counter.v rtl/csr/wts_csr_stat.v \
  dv/checkers/wts_fifo_chk.sv dv/checkers/wts_frer_stat_chk.sv dv/checkers/wts_csr_counter_chk.sv \
  dv/checkers/wts_csr_pend_chk.sv dv/checkers/wts_csr_evq_chk.sv dv/checkers/wts_csr_stat_chk.sv \
  dv/unit/hdr/tb_wts_frer_stat.sv

WTS_TESTS += frer_stat_flood
frer_stat_flood_TOP := tb_wts_frer_stat
frer_stat_flood_SRCS := $(FRER_STAT_SRCS)
frer_stat_flood_FLAGS := $(HDR_FLAGS) -Wno-UNUSEDPARAM
frer_stat_flood_ARGS := +seed=11
