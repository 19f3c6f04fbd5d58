`verilator_config
// Every module includes the whole shared localparam set and uses only part of it
lint_off -rule UNUSEDPARAM -file "*" -match "*RDD_*"
// The synchronized reset is, by design, the asynchronous reset of every other flop
lint_off -rule SYNCASYNCNET -file "*rtl/lib/rdd_rst_sync.v"
