+define+RDD_TRIPLE
+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/rbk/files.f
-f rtl/err/files.f
rtl/stc/rdd_stc_test.v
dv/checkers/rdd_rbk_chk.sv
dv/checkers/rdd_err_chk.sv
dv/unit/rbk_stc/tb_rbk_stc.sv
dv/unit/rbk_stc_triple/tb_rbk_stc_triple.sv
