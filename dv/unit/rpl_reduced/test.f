+incdir+rtl/include
+incdir+rtl/include/reduced
+define+RDD_REDUCED
rtl/lib/rdd_rst_stage.v
-f rtl/rpl/files.f
dv/checkers/rdd_rpl_chk.sv
dv/checkers/rdd_rpl_props.sv
dv/unit/rpl/tb_rpl.sv
dv/unit/rpl_reduced/tb_rpl_reduced.sv
