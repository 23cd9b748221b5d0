CSR_RTL := rtl/common/wts_fifo.v rtl/common/wts_ram_1r1w.v \
  rtl/csr/wts_csr_axil.v rtl/csr/wts_csr_regs.v rtl/csr/wts_csr_tbl.v rtl/csr/wts_csr_bus.v \
  rtl/csr/wts_csr_pend.v rtl/csr/wts_csr_evq.v rtl/csr/wts_csr_counter.v rtl/csr/wts_csr_stat.v \
  rtl/csr/wts_csr.v
CSR_CHECKERS := dv/checkers/wts_csr_chk.sv dv/checkers/wts_csr_counter_chk.sv \
  dv/checkers/wts_csr_pend_chk.sv dv/checkers/wts_csr_evq_chk.sv dv/checkers/wts_csr_stat_chk.sv

# The shared include files declare every field of the design and each module
# reads only the ones it needs. The unit testbench leaves the configuration
# outputs open because the top-level tests check them.
CSR_FLAGS := -Wno-UNUSEDPARAM +incdir+dv/unit/csr

WTS_TESTS += csr_unit
csr_unit_TOP := tb_wts_csr
csr_unit_SRCS := $(CSR_RTL) $(CSR_CHECKERS) dv/unit/csr/tb_wts_csr.sv
csr_unit_FLAGS := $(CSR_FLAGS) -Wno-PINCONNECTEMPTY
csr_unit_ARGS := +seed=1

# Every source at its worst event pattern while one counter engine after the
# other is read back to back, in the build of csr_unit
WTS_TESTS += csr_counter_load
csr_counter_load_BUILD := csr_unit
csr_counter_load_TOP := tb_wts_csr
csr_counter_load_SRCS := $(csr_unit_SRCS)
csr_counter_load_FLAGS := $(csr_unit_FLAGS)
csr_counter_load_ARGS := +seed=1 +load

# The C register header is compiled into the testbench and compared with the
# RTL include files name by name. scripts/regs_header writes the header and
# both name lists, and the test fails if any of them is stale.
WTS_TESTS += csr_regs_header
csr_regs_header_TOP := tb_wts_regs_hdr
csr_regs_header_SRCS := dv/unit/csr/tb_wts_regs_hdr.sv $(abspath dv/unit/csr/wts_regs_hdr.c)
csr_regs_header_FLAGS := -Wno-UNUSEDPARAM +incdir+dv/unit/csr -CFLAGS -I$(abspath sw/include)
csr_regs_header_ARGS := +seed=1
