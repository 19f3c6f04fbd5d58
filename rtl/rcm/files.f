rtl/rcm/rdd_rcm_matrix.v
rtl/rcm/rdd_rcm_free.v
rtl/rcm/rdd_rcm_ffs.v
rtl/rcm/rdd_rcm_queue.v
rtl/rcm/rdd_rcm_pick.v
rtl/rcm/rdd_rcm_grant.v
rtl/rcm/rdd_rcm.v
