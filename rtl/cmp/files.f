rtl/cmp/rdd_cmp.v
