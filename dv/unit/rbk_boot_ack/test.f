+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
-f rtl/rbk/files.f
dv/checkers/rdd_rbk_chk.sv
dv/checkers/rdd_rbk_props.sv
dv/unit/rbk_boot_ack/tb_rbk_boot_ack.sv
