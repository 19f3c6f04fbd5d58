+define+RDD_TRIPLE
+incdir+rtl/include
+incdir+rtl/include/full
-f rtl/stc/files.f
dv/checkers/rdd_stc_chk.sv
dv/unit/stc_triple/tb_stc_triple.sv
