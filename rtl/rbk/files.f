rtl/rbk/rdd_rbk.v
