[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
# Cut the close tracker, so its read requests and closes are free inputs
read_slang -I. wts_ram_1rw.v wts_rr_arb.v wts_tas_gen.v wts_tas_scan.v wts_tas_offset.v wts_tas_hold.v wts_tas_track.v wts_tas_gcl.v wts_tas_gcl_fv.sv --top wts_tas_gcl_fv --blackboxed-module wts_tas_track
cutpoint -blackbox
prep -top wts_tas_gcl_fv

[files]
../../../rtl/include/wts_defs.vh
../../../rtl/include/wts_regs.vh
../../../rtl/include/wts_tas.vh
../../../rtl/include/wts_tas_time.vh
../../../rtl/common/wts_ram_1rw.v
../../../rtl/common/wts_rr_arb.v
../../../rtl/tas/wts_tas_gen.v
../../../rtl/tas/wts_tas_scan.v
../../../rtl/tas/wts_tas_offset.v
../../../rtl/tas/wts_tas_hold.v
../../../rtl/tas/wts_tas_track.v
../../../rtl/tas/wts_tas_gcl.v
wts_tas_gcl_fv.sv
