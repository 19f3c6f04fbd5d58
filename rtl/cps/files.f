rtl/cps/rdd_secded_enc.v
rtl/cps/rdd_secded_dec.v
rtl/cps/rdd_cps_maps.v
rtl/cps/rdd_cps_bank.v
rtl/cps/rdd_cps_pool.v
rtl/cps/rdd_cps.v
