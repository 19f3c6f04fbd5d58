`verilator_config
// Every module includes the whole shared localparam set and uses only part of it
lint_off -rule UNUSEDPARAM -file "*" -match "*RDD_*"
// The synchronized reset is, by design, the asynchronous reset of every other flop
lint_off -rule SYNCASYNCNET -file "*rtl/lib/rdd_rst_sync.v"
// The bound checker and the unit test read the third core's final signature. Inside the unit only the third accumulator's own compares use it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sig/rdd_sig.v" -match "*rdd_sig_third_sig_r5*"
