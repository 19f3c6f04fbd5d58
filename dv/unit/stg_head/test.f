+define+RDD_STG_HEAD
+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_fifo.v
-f rtl/stg/files.f
-f rtl/cmp/files.f
dv/checkers/rdd_stg_chk.sv
dv/checkers/rdd_cmp_chk.sv
dv/checkers/rdd_stg_props.sv
dv/unit/stg/tb_stg.sv
dv/unit/stg_head/tb_stg_head.sv
