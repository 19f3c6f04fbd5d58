+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/ivl/files.f
-f rtl/err/files.f
dv/checkers/rdd_ivl_chk.sv
dv/checkers/rdd_err_chk.sv
dv/unit/ivl_err/tb_ivl_err.sv
