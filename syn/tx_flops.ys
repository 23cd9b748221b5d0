# Flop count of wts_tx at the full build's parameters, run from the
# repository root with TMPDIR=/tmp yosys -s syn/tx_flops.ys
read_liberty -lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
read_slang -D SYNTHESIS -D WTS_ASAP7_MACROS --keep-hierarchy --compat=vcs --ignore-assertions --top wts_tx -I rtl/include rtl/common/wts_fifo.v rtl/common/wts_fifo_ram.v rtl/common/wts_ram_1r1w.v rtl/common/wts_ram_1rw.v rtl/common/wts_reset_sync.v rtl/common/wts_rr_arb.v rtl/common/wts_sync.v rtl/tx/wts_tx.v rtl/tx/wts_tx_edit.v rtl/tx/wts_tx_bank.v rtl/tx/wts_tx_store.v rtl/tx/wts_tx_rec.v rtl/tx/wts_tx_stream.v rtl/tx/wts_tx_ts.v rtl/ptp/wts_ptp_time_add.v -G NUM_PORTS=12 --blackboxed-module fakeregfile_128x64
setattr -unset init
hierarchy -top wts_tx
proc
opt -fast
memory
opt_clean
stat -width
