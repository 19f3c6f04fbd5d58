rtl/lib/rdd_rst_sync.v
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_fifo.v
rtl/lib/rdd_ram_sp.v
rtl/lib/rdd_ram_1r1w.v
rtl/lib/rdd_vote3.v
-f rtl/stg/files.f
-f rtl/cmp/files.f
-f rtl/sig/files.f
-f rtl/ivl/files.f
-f rtl/rcm/files.f
-f rtl/cps/files.f
-f rtl/vsb/files.f
-f rtl/rpl/files.f
-f rtl/rbk/files.f
-f rtl/err/files.f
-f rtl/stc/files.f
rtl/top/rdd_top.v
