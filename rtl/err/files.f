rtl/err/rdd_err_class.v
rtl/err/rdd_err_log.v
rtl/err/rdd_err_fault.v
rtl/err/rdd_err.v
