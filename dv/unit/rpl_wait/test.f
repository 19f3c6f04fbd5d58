+incdir+rtl/include
+incdir+rtl/include/full
-f rtl/rpl/files.f
dv/unit/rpl_wait/tb_rpl_wait.sv
