# Table contents after reset, read through the table engine of the whole
# switch. Units that are still being written may warn, which the lint target
# reports, so warnings do not stop this build.

WTS_TESTS += top_table_reset
top_table_reset_TOP := tb_top_tables
top_table_reset_SRCS := -f rtl/wts_rtl.f $(wildcard dv/checkers/*.sv) dv/top/tables/tb_top_tables.sv
top_table_reset_FLAGS := -Wno-fatal +incdir+dv/unit/csr
top_table_reset_ARGS := +seed=1
