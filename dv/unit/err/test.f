+incdir+rtl/include
+incdir+rtl/include/full
-f rtl/err/files.f
dv/checkers/rdd_err_chk.sv
dv/unit/err/tb_err.sv
