rtl/rpl/rdd_rpl.v
