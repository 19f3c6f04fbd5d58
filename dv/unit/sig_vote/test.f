+define+RDD_TRIPLE
+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_vote3.v
-f rtl/sig/files.f
dv/checkers/rdd_sig_chk.sv
dv/unit/sig_vote/tb_sig_vote.sv
