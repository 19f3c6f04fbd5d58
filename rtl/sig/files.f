rtl/sig/rdd_sig_acc.v
rtl/sig/rdd_sig.v
