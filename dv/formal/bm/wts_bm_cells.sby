[tasks]
bmc default
cover default
prove

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
prove: mode prove

# abc pdr does not close the proof in the time of make formal, and every
# BMC step past 11 takes about four times as long as the one before, so the
# default task is bounded
[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: abc pdr

[script]
read_slang -I. wts_ram_1r1w.v wts_fifo.v wts_fifo_ram.v wts_bm_free.v wts_bm_release.v wts_bm_cells_fv.sv --top wts_bm_cells_fv
prep -top wts_bm_cells_fv
# Map the word cells here, so the out-of-range bits of part selects become
# free inputs before the AIGER export, which refuses undefined bits
~cover: flatten
~cover: techmap
~cover: setundef -anyseq

[files]
../../../rtl/include/wts_defs.vh
../../../rtl/include/wts_bm.vh
../../../rtl/common/wts_ram_1r1w.v
../../../rtl/common/wts_fifo.v
../../../rtl/common/wts_fifo_ram.v
../../../rtl/bm/wts_bm_free.v
../../../rtl/bm/wts_bm_release.v
wts_bm_cells_fv.sv
