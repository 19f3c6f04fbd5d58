+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_vote3.v
-f rtl/cmp/files.f
dv/checkers/rdd_cmp_chk.sv
dv/unit/cmp_split/tb_cmp_split.sv
