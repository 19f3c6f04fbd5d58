+incdir+rtl/include
+define+RDD_TRIPLE
+define+RDD_REDUCED
+incdir+rtl/include/reduced
-f rtl/triple_reduced.f
-f rtl/sim.f
dv/checkers/rdd_cmp_chk.sv
dv/checkers/rdd_cps_chk.sv
dv/checkers/rdd_err_chk.sv
dv/checkers/rdd_ivl_chk.sv
dv/checkers/rdd_rbk_chk.sv
dv/checkers/rdd_rcm_chk.sv
dv/checkers/rdd_rpl_chk.sv
dv/checkers/rdd_sig_chk.sv
dv/checkers/rdd_stc_chk.sv
dv/checkers/rdd_stg_chk.sv
dv/checkers/rdd_vsb_chk.sv
dv/tb/rdd_tb_pkg.sv
dv/tb/rdd_tb_core.sv
dv/tb/rdd_tb_fabric.sv
dv/tb/rdd_tb_apb.sv
dv/tb/rdd_tb_fcu.sv
dv/tb/rdd_tb_refmodel.sv
dv/tb/tb_top.sv
dv/checkers/rdd_cover.sv
dv/checkers/rdd_top_chk.sv
