# Flop count of wts_rx at the full build's parameters, run from the
# repository root with TMPDIR=/tmp yosys -s syn/rx_flops.ys
read_liberty -lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
read_slang -D SYNTHESIS -D WTS_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions --top wts_rx -I rtl/include rtl/common/wts_fifo.v rtl/common/wts_fifo_ram.v rtl/common/wts_ram_1r1w.v rtl/common/wts_ram_1rw.v rtl/common/wts_reset_sync.v rtl/common/wts_rr_arb.v rtl/common/wts_sync.v rtl/rx/wts_rx.v rtl/rx/wts_rx_arb.v rtl/rx/wts_rx_stamp.v rtl/rx/wts_rx_stream.v rtl/rx/wts_rx_write.v rtl/ptp/wts_ptp_time_add.v -G NUM_PORTS=12 -G NUM_CELLS=8192 -G FAST_PORT_BASE=8 --blackboxed-module fakeregfile_128x64
setattr -unset init
synth -top wts_rx -noabc
stat -top wts_rx
