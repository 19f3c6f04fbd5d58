+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_fifo.v
-f rtl/stg/files.f
dv/checkers/rdd_stg_chk.sv
dv/checkers/rdd_stg_props.sv
dv/unit/stg_split/tb_stg_split.sv
