rtl/stg/rdd_stg_ret.v
rtl/stg/rdd_stg_bundle.v
rtl/stg/rdd_stg_hold.v
rtl/stg/rdd_stg_lookup.v
rtl/stg/rdd_stg_issue.v
rtl/stg/rdd_stg_chk_issue.v
rtl/stg/rdd_stg_inv.v
rtl/stg/rdd_stg_count.v
rtl/stg/rdd_stg_fabric.v
rtl/stg/rdd_stg.v
