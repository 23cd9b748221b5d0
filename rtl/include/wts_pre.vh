// Preemption control definitions

// Stream of a class in pre_tc_pmac
localparam WTS_PRE_CLASS_EXPRESS = 1'b0;
localparam WTS_PRE_CLASS_PREEMPTABLE = 1'b1;
