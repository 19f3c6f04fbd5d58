rtl/lib/rdd_rst_sync.v
rtl/top/rdd_top.v
