+incdir+rtl/include
+incdir+rtl/include/full
-f rtl/rpl/files.f
dv/checkers/rdd_rpl_chk.sv
dv/checkers/rdd_rpl_props.sv
dv/unit/rpl/tb_rpl.sv
