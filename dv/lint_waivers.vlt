`verilator_config
// Rules relaxed for testbench and checker code only

// Checker files hold a bind statement beside the checker module
lint_off -rule DECLFILENAME -file "dv/*"
// Checkers see every port of the bound module, and not every check uses all
lint_off -rule UNUSEDSIGNAL -file "dv/*"
lint_off -rule UNUSEDPARAM -file "dv/*"
// Reference models use integer arithmetic on narrower signals
lint_off -rule WIDTHEXPAND -file "dv/*"
lint_off -rule WIDTHTRUNC -file "dv/*"
// Testbench processes use blocking assignments and delays on purpose
lint_off -rule BLKSEQ -file "dv/*"
lint_off -rule INITIALDLY -file "dv/*"
lint_off -rule STMTDLY -file "dv/*"
// Checkers sample reset in properties and use it in disable iff and async flops
lint_off -rule SYNCASYNCNET -file "dv/*"
// Testbenches use random delays, which are never zero
lint_off -rule ZERODLY -file "dv/*"
