# Common library unit tests

COMMON_ASAP7_MODELS := $(wildcard rtl/asap7/*.v)

# Single-port RAM, behavioural and tiled
COMMON_RAM_1RW_SRCS := $(COMMON_ASAP7_MODELS) rtl/common/wts_ram_1rw.v \
  dv/checkers/wts_ram_1rw_chk.sv dv/unit/common/tb_wts_ram_1rw.sv

WTS_TESTS += common_ram_1rw_small
common_ram_1rw_small_TOP := tb_wts_ram_1rw
common_ram_1rw_small_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_small_FLAGS := -GWIDTH=16 -GDEPTH=8
common_ram_1rw_small_ARGS := +seed=1

WTS_TESTS += common_ram_1rw_behavioural
common_ram_1rw_behavioural_TOP := tb_wts_ram_1rw
common_ram_1rw_behavioural_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_behavioural_FLAGS := -GWIDTH=78 -GDEPTH=2048
common_ram_1rw_behavioural_ARGS := +seed=2

# Macro indices: 0 64x21, 1 64x25, 2 64x28, 4 128x64, 5 256x32, 6 256x34,
# 7 256x256, 8 2048x39
WTS_TESTS += common_ram_1rw_macro_4096_bits
common_ram_1rw_macro_4096_bits_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_4096_bits_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_4096_bits_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=64 -GDEPTH=64
common_ram_1rw_macro_4096_bits_ARGS := +seed=3

WTS_TESTS += common_ram_1rw_macro_2048x39
common_ram_1rw_macro_2048x39_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_2048x39_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_2048x39_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=78 -GDEPTH=2048 -GEXPECT_MACRO=8
common_ram_1rw_macro_2048x39_ARGS := +seed=4

WTS_TESTS += common_ram_1rw_macro_256x32
common_ram_1rw_macro_256x32_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_256x32_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_256x32_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=32 -GDEPTH=4096 -GEXPECT_MACRO=5
common_ram_1rw_macro_256x32_ARGS := +seed=5

WTS_TESTS += common_ram_1rw_macro_64x21
common_ram_1rw_macro_64x21_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_64x21_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_64x21_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=21 -GDEPTH=300 -GEXPECT_MACRO=0
common_ram_1rw_macro_64x21_ARGS := +seed=6

WTS_TESTS += common_ram_1rw_macro_64x25
common_ram_1rw_macro_64x25_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_64x25_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_64x25_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=25 -GDEPTH=192 -GEXPECT_MACRO=1
common_ram_1rw_macro_64x25_ARGS := +seed=7

WTS_TESTS += common_ram_1rw_macro_64x28
common_ram_1rw_macro_64x28_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_64x28_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_64x28_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=28 -GDEPTH=256 -GEXPECT_MACRO=2
common_ram_1rw_macro_64x28_ARGS := +seed=8

WTS_TESTS += common_ram_1rw_macro_128x64
common_ram_1rw_macro_128x64_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_128x64_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_128x64_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=64 -GDEPTH=128 -GEXPECT_MACRO=4
common_ram_1rw_macro_128x64_ARGS := +seed=9

WTS_TESTS += common_ram_1rw_macro_256x34
common_ram_1rw_macro_256x34_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_256x34_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_256x34_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=34 -GDEPTH=256 -GEXPECT_MACRO=6
common_ram_1rw_macro_256x34_ARGS := +seed=10

WTS_TESTS += common_ram_1rw_macro_256x256
common_ram_1rw_macro_256x256_TOP := tb_wts_ram_1rw
common_ram_1rw_macro_256x256_SRCS := $(COMMON_RAM_1RW_SRCS)
common_ram_1rw_macro_256x256_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=256 -GDEPTH=256 -GEXPECT_MACRO=7
common_ram_1rw_macro_256x256_ARGS := +seed=11

# Two-port RAM, behavioural and tiled
COMMON_RAM_1R1W_SRCS := $(COMMON_ASAP7_MODELS) rtl/common/wts_ram_1r1w.v \
  dv/checkers/wts_ram_1r1w_chk.sv dv/unit/common/tb_wts_ram_1r1w.sv

WTS_TESTS += common_ram_1r1w_small
common_ram_1r1w_small_TOP := tb_wts_ram_1r1w
common_ram_1r1w_small_SRCS := $(COMMON_RAM_1R1W_SRCS)
common_ram_1r1w_small_FLAGS := -GWIDTH=16 -GDEPTH=8
common_ram_1r1w_small_ARGS := +seed=1

WTS_TESTS += common_ram_1r1w_behavioural
common_ram_1r1w_behavioural_TOP := tb_wts_ram_1r1w
common_ram_1r1w_behavioural_SRCS := $(COMMON_RAM_1R1W_SRCS)
common_ram_1r1w_behavioural_FLAGS := -GWIDTH=100 -GDEPTH=300
common_ram_1r1w_behavioural_ARGS := +seed=2

WTS_TESTS += common_ram_1r1w_macro_4096_bits
common_ram_1r1w_macro_4096_bits_TOP := tb_wts_ram_1r1w
common_ram_1r1w_macro_4096_bits_SRCS := $(COMMON_RAM_1R1W_SRCS)
common_ram_1r1w_macro_4096_bits_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=32 -GDEPTH=128
common_ram_1r1w_macro_4096_bits_ARGS := +seed=3

WTS_TESTS += common_ram_1r1w_macro_one
common_ram_1r1w_macro_one_TOP := tb_wts_ram_1r1w
common_ram_1r1w_macro_one_SRCS := $(COMMON_RAM_1R1W_SRCS)
common_ram_1r1w_macro_one_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=64 -GDEPTH=128 -GEXPECT_MACROS=1
common_ram_1r1w_macro_one_ARGS := +seed=4

WTS_TESTS += common_ram_1r1w_macro_partial
common_ram_1r1w_macro_partial_TOP := tb_wts_ram_1r1w
common_ram_1r1w_macro_partial_SRCS := $(COMMON_RAM_1R1W_SRCS)
common_ram_1r1w_macro_partial_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=100 -GDEPTH=300 -GEXPECT_MACROS=1
common_ram_1r1w_macro_partial_ARGS := +seed=5

WTS_TESTS += common_ram_1r1w_macro_deep
common_ram_1r1w_macro_deep_TOP := tb_wts_ram_1r1w
common_ram_1r1w_macro_deep_SRCS := $(COMMON_RAM_1R1W_SRCS)
common_ram_1r1w_macro_deep_FLAGS := -DWTS_ASAP7_MACROS -GWIDTH=13 -GDEPTH=8192 -GEXPECT_MACROS=1
common_ram_1r1w_macro_deep_ARGS := +seed=6

# FIFOs
COMMON_FIFO_SRCS := $(COMMON_ASAP7_MODELS) rtl/common/wts_ram_1r1w.v rtl/common/wts_fifo.v \
  rtl/common/wts_fifo_ram.v dv/checkers/wts_ram_1r1w_chk.sv dv/checkers/wts_fifo_chk.sv \
  dv/checkers/wts_fifo_ram_chk.sv dv/unit/common/tb_wts_fifo.sv

WTS_TESTS += common_fifo_depth1
common_fifo_depth1_TOP := tb_wts_fifo
common_fifo_depth1_SRCS := $(COMMON_FIFO_SRCS)
common_fifo_depth1_FLAGS := -GDEPTH=1
common_fifo_depth1_ARGS := +seed=1

WTS_TESTS += common_fifo_depth5
common_fifo_depth5_TOP := tb_wts_fifo
common_fifo_depth5_SRCS := $(COMMON_FIFO_SRCS)
common_fifo_depth5_FLAGS := -GDEPTH=5
common_fifo_depth5_BUILD := common_fifo_depth5
common_fifo_depth5_ARGS := +seed=1

WTS_TESTS += common_fifo_depth5_seed2
common_fifo_depth5_seed2_BUILD := common_fifo_depth5
common_fifo_depth5_seed2_ARGS := +seed=2

WTS_TESTS += common_fifo_depth8
common_fifo_depth8_TOP := tb_wts_fifo
common_fifo_depth8_SRCS := $(COMMON_FIFO_SRCS)
common_fifo_depth8_FLAGS := -GDEPTH=8
common_fifo_depth8_ARGS := +seed=3

WTS_TESTS += common_fifo_ram_depth2
common_fifo_ram_depth2_TOP := tb_wts_fifo
common_fifo_ram_depth2_SRCS := $(COMMON_FIFO_SRCS)
common_fifo_ram_depth2_FLAGS := -GRAM_FIFO=1 -GDEPTH=2
common_fifo_ram_depth2_ARGS := +seed=1

WTS_TESTS += common_fifo_ram_depth7
common_fifo_ram_depth7_TOP := tb_wts_fifo
common_fifo_ram_depth7_SRCS := $(COMMON_FIFO_SRCS)
common_fifo_ram_depth7_FLAGS := -GRAM_FIFO=1 -GDEPTH=7
common_fifo_ram_depth7_ARGS := +seed=2

WTS_TESTS += common_fifo_ram_depth16
common_fifo_ram_depth16_TOP := tb_wts_fifo
common_fifo_ram_depth16_SRCS := $(COMMON_FIFO_SRCS)
common_fifo_ram_depth16_FLAGS := -GRAM_FIFO=1 -GDEPTH=16
common_fifo_ram_depth16_ARGS := +seed=3

WTS_TESTS += common_fifo_ram_macro
common_fifo_ram_macro_TOP := tb_wts_fifo
common_fifo_ram_macro_SRCS := $(COMMON_FIFO_SRCS)
common_fifo_ram_macro_FLAGS := -DWTS_ASAP7_MACROS -GRAM_FIFO=1 -GWIDTH=40 -GDEPTH=300
common_fifo_ram_macro_ARGS := +seed=4

# Round-robin arbiter
COMMON_ARB_SRCS := rtl/common/wts_rr_arb.v dv/checkers/wts_rr_arb_chk.sv \
  dv/unit/common/tb_wts_rr_arb.sv

WTS_TESTS += common_rr_arb_n1
common_rr_arb_n1_TOP := tb_wts_rr_arb
common_rr_arb_n1_SRCS := $(COMMON_ARB_SRCS)
common_rr_arb_n1_FLAGS := -GN=1
common_rr_arb_n1_ARGS := +seed=1

WTS_TESTS += common_rr_arb_n5
common_rr_arb_n5_TOP := tb_wts_rr_arb
common_rr_arb_n5_SRCS := $(COMMON_ARB_SRCS)
common_rr_arb_n5_FLAGS := -GN=5
common_rr_arb_n5_ARGS := +seed=2

WTS_TESTS += common_rr_arb_n12
common_rr_arb_n12_TOP := tb_wts_rr_arb
common_rr_arb_n12_SRCS := $(COMMON_ARB_SRCS)
common_rr_arb_n12_FLAGS := -GN=12
common_rr_arb_n12_ARGS := +seed=3

WTS_TESTS += common_rr_arb_n32
common_rr_arb_n32_TOP := tb_wts_rr_arb
common_rr_arb_n32_SRCS := $(COMMON_ARB_SRCS)
common_rr_arb_n32_FLAGS := -GN=32
common_rr_arb_n32_ARGS := +seed=4

# Synchronizers
WTS_TESTS += common_sync
common_sync_TOP := tb_wts_sync
common_sync_SRCS := rtl/common/wts_sync.v rtl/common/wts_reset_sync.v \
  dv/checkers/wts_sync_chk.sv dv/checkers/wts_reset_sync_chk.sv dv/unit/common/tb_wts_sync.sv
common_sync_ARGS := +seed=1

WTS_TESTS += common_sync_reset_pulse
common_sync_reset_pulse_BUILD := common_sync
common_sync_reset_pulse_ARGS := +seed=2 +test=reset_pulse
