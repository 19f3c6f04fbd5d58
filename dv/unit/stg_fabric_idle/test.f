+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_fifo.v
rtl/stg/rdd_stg_inv.v
rtl/stg/rdd_stg_count.v
rtl/stg/rdd_stg_fabric.v
dv/unit/stg_fabric_idle/tb_stg_fabric_idle.sv
