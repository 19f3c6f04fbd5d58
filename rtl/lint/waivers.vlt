`verilator_config
// Every module includes the whole shared localparam set and uses only part of it
lint_off -rule UNUSEDPARAM -file "*" -match "*RDD_*"
// The synchronized reset is, by design, the asynchronous reset of every other flop
lint_off -rule SYNCASYNCNET -file "*rtl/lib/rdd_rst_sync.v"
// The bound checker and the unit test read the third core's final signature. Inside the unit only the third accumulator's own compares use it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sig/rdd_sig.v" -match "*rdd_sig_third_sig_r5*"
// Split-mode outputs of rdd_stc for the switch ports of rdd_err and rdd_rbk, unread until those ports exist
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdd_top.v" -match "*'stc_mode_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdd_top.v" -match "*'cfg_split_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdd_top.v" -match "*'cfg_split_pc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdd_top.v" -match "*'stc_st_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rdd_top.v" -match "*'stc_switch_irq'*"
