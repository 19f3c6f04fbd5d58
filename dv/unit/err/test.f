+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/err/files.f
dv/checkers/rdd_err_chk.sv
dv/unit/err/tb_err.sv
