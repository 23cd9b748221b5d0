GCL_SRCS := rtl/common/wts_rr_arb.v rtl/common/wts_ram_1rw.v \
  rtl/tas/wts_tas.v rtl/tas/wts_tas_sel.v rtl/tas/wts_tas_cbs.v rtl/tas/wts_tas_regs.v \
  rtl/tas/wts_tas_gcl.v rtl/tas/wts_tas_gen.v rtl/tas/wts_tas_scan.v rtl/tas/wts_tas_offset.v rtl/tas/wts_tas_hold.v rtl/tas/wts_tas_track.v \
  rtl/tas/wts_tas_guard.v rtl/tas/wts_tas_start.v rtl/tas/wts_tas_sdu.v rtl/tas/wts_tas_wire.v \
  rtl/tas/wts_tas_div.v rtl/pre/wts_pre.v \
  dv/checkers/wts_rr_arb_chk.sv dv/checkers/wts_ram_1rw_chk.sv dv/checkers/wts_tas_sel_chk.sv \
  dv/checkers/wts_tas_gcl_chk.sv dv/checkers/wts_tas_close_chk.sv dv/checkers/wts_tas_track_chk.sv \
  dv/checkers/wts_tas_gen_chk.sv dv/checkers/wts_tas_chk.sv dv/checkers/wts_tas_start_chk.sv \
  dv/checkers/wts_pre_chk.sv \
  dv/unit/gcl/tb_wts_gcl.sv

WTS_TESTS += tas_gcl
tas_gcl_TOP := tb_wts_gcl
tas_gcl_SRCS := $(GCL_SRCS)
tas_gcl_ARGS := +seed=1
# The gate list benches simulate for minutes, so they build optimized
tas_gcl_OPT := -O1

WTS_TESTS += tas_gcl_long
tas_gcl_long_TOP := tb_wts_gcl
tas_gcl_long_SRCS := $(GCL_SRCS)
tas_gcl_long_BUILD := tas_gcl
tas_gcl_long_ARGS := +seed=7 +long

WTS_TESTS += tas_gcl_full
tas_gcl_full_TOP := tb_wts_gcl
tas_gcl_full_SRCS := $(GCL_SRCS)
tas_gcl_full_FLAGS := -GNUM_PORTS=12
tas_gcl_full_ARGS := +seed=2
tas_gcl_full_OPT := -O1

WTS_TESTS += tas_gcl_seed4
tas_gcl_seed4_TOP := tb_wts_gcl
tas_gcl_seed4_SRCS := $(GCL_SRCS)
tas_gcl_seed4_BUILD := tas_gcl
tas_gcl_seed4_ARGS := +seed=4

WTS_TESTS += tas_gcl_seed5
tas_gcl_seed5_TOP := tb_wts_gcl
tas_gcl_seed5_SRCS := $(GCL_SRCS)
tas_gcl_seed5_BUILD := tas_gcl
tas_gcl_seed5_ARGS := +seed=5

WTS_TESTS += tas_gcl_seed6
tas_gcl_seed6_TOP := tb_wts_gcl
tas_gcl_seed6_SRCS := $(GCL_SRCS)
tas_gcl_seed6_BUILD := tas_gcl
tas_gcl_seed6_ARGS := +seed=6

WTS_TESTS += tas_gcl_divide
tas_gcl_divide_TOP := tb_wts_gcl
tas_gcl_divide_SRCS := $(GCL_SRCS)
tas_gcl_divide_BUILD := tas_gcl
tas_gcl_divide_ARGS := +seed=8 +divide
