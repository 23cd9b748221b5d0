[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_verilog -I. -sv wts_frer_rcv_alg.v
read_verilog -formal -sv wts_frer_rcv_fv.sv
prep -top wts_frer_rcv_fv

[files]
../../../rtl/include/wts_defs.vh
../../../rtl/include/wts_frer.vh
../../../rtl/frer/wts_frer_rcv_alg.v
wts_frer_rcv_fv.sv
