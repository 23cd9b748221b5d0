[tasks]
bmc default
cover default
prove

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8
prove: mode prove

# abc pdr does not close the proof in the time of make formal, and every
# BMC step past 6 takes about three times as long as the one before, so the
# default task is bounded
[engines]
bmc: abc bmc3
cover: smtbmc boolector
prove: abc pdr

[script]
read_slang -I. wts_ram_1r1w.v wts_fifo_ram.v wts_rr_arb.v wts_qm.v wts_qm_fv.sv --top wts_qm_fv
prep -top wts_qm_fv
# Map the word cells here, so the out-of-range bits of part selects become
# free inputs before the AIGER export, which refuses undefined bits
~cover: flatten
~cover: techmap
~cover: setundef -anyseq

[files]
../../../rtl/include/wts_defs.vh
../../../rtl/include/wts_regs.vh
../../../rtl/include/wts_qm.vh
../../../rtl/common/wts_ram_1r1w.v
../../../rtl/common/wts_fifo_ram.v
../../../rtl/common/wts_rr_arb.v
../../../rtl/qm/wts_qm.v
wts_qm_fv.sv
