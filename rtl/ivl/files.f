rtl/ivl/rdd_ivl_close.v
rtl/ivl/rdd_ivl_track.v
rtl/ivl/rdd_ivl.v
