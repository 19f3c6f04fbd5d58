rtl/vsb/rdd_vsb_rec.v
rtl/vsb/rdd_vsb_entries.v
rtl/vsb/rdd_vsb_tail.v
rtl/vsb/rdd_vsb_status.v
rtl/vsb/rdd_vsb_rel.v
rtl/vsb/rdd_vsb.v
