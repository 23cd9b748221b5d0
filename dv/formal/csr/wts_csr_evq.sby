[tasks]
shared
copy

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog wts_csr_evq.v
read_verilog -formal -sv wts_csr_evq_fv.sv
shared: chparam -set SHARED 1 wts_csr_evq_fv
copy: chparam -set SHARED 0 wts_csr_evq_fv
prep -top wts_csr_evq_fv

[files]
../../../rtl/csr/wts_csr_evq.v
wts_csr_evq_fv.sv
