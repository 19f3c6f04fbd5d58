+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/stc/files.f
dv/checkers/rdd_stc_chk.sv
dv/unit/stc/tb_stc.sv
