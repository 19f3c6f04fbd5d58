rtl/stc/rdd_stc_regs.v
rtl/stc/rdd_stc_test.v
rtl/stc/rdd_stc.v
