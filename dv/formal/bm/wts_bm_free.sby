[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_verilog -sv wts_ram_1r1w.v wts_fifo_ram.v wts_bm_free.v
read_verilog -formal -sv wts_bm_free_fv.sv
prep -top wts_bm_free_fv

[files]
../../../rtl/include/wts_bm.vh
../../../rtl/common/wts_ram_1r1w.v
../../../rtl/common/wts_fifo_ram.v
../../../rtl/bm/wts_bm_free.v
wts_bm_free_fv.sv
