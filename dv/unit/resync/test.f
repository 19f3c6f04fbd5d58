+define+RDD_TRIPLE
+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_vote3.v
-f rtl/ivl/files.f
-f rtl/err/files.f
-f rtl/rbk/files.f
-f rtl/cmp/files.f
dv/checkers/rdd_ivl_chk.sv
dv/checkers/rdd_err_chk.sv
dv/checkers/rdd_rbk_chk.sv
dv/checkers/rdd_cmp_chk.sv
dv/unit/resync/tb_resync.sv
