+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/rbk/files.f
-f rtl/err/files.f
dv/checkers/rdd_rbk_chk.sv
dv/checkers/rdd_rbk_props.sv
dv/checkers/rdd_err_chk.sv
dv/unit/rbk_split/tb_rbk_split.sv
