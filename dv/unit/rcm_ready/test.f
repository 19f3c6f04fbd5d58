+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/lib/rdd_ram_sp.v
-f rtl/macros/sim/files.f
-f rtl/rcm/files.f
-f rtl/cps/files.f
dv/checkers/rdd_rcm_chk.sv
dv/checkers/rdd_cps_chk.sv
dv/checkers/rdd_rcm_props.sv
dv/unit/rcm_ready/tb_rcm_ready.sv
