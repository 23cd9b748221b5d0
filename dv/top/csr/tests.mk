# The register tests run on the whole switch, so every unit is compiled. Units
# that are still being written may warn, which the lint target reports, so
# warnings do not stop this build.
CSR_TOP_RTL := $(filter-out rtl/asap7/%,$(wildcard rtl/*/*.v)) rtl/wts_top.v

WTS_TESTS += csr_top_regs
csr_top_regs_TOP := tb_top_csr
csr_top_regs_SRCS := $(CSR_TOP_RTL) $(wildcard dv/checkers/wts_csr*_chk.sv) \
  dv/checkers/wts_fifo_chk.sv dv/checkers/wts_ram_1r1w_chk.sv dv/top/csr/tb_top_csr.sv
csr_top_regs_FLAGS := -Wno-fatal -Wno-UNUSEDPARAM +incdir+dv/unit/csr
csr_top_regs_ARGS := +seed=1
