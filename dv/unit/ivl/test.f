+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/ivl/files.f
dv/checkers/rdd_ivl_chk.sv
dv/unit/ivl/tb_ivl.sv
