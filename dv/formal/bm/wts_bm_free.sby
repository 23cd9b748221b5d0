[tasks]
prove default
cover default
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 12

# Bitwuzla closes the induction step in about a minute. Neither yices nor
# abc pdr had closed the proof after ten minutes.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc: smtbmc yices

[script]
read_slang -I. wts_ram_1r1w.v wts_fifo_ram.v wts_bm_free.v wts_bm_free_fv.sv --top wts_bm_free_fv
prep -top wts_bm_free_fv

[files]
../../../rtl/include/wts_bm.vh
../../../rtl/common/wts_ram_1r1w.v
../../../rtl/common/wts_fifo_ram.v
../../../rtl/bm/wts_bm_free.v
wts_bm_free_fv.sv
