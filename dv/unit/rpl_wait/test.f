+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/rpl/files.f
dv/unit/rpl_wait/tb_rpl_wait.sv
