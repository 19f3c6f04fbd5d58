+incdir+rtl/include
+incdir+rtl/include/reduced
rtl/lib/rdd_rst_stage.v
-f rtl/ivl/files.f
rtl/macros/sim/fakeregfile_64x64.v
rtl/lib/rdd_ram_1r1w.v
-f rtl/vsb/files.f
dv/checkers/rdd_ivl_chk.sv
dv/checkers/rdd_vsb_chk.sv
dv/unit/ivl_vsb/tb_ivl_vsb.sv
dv/unit/ivl_vsb_reduced/tb_ivl_vsb_reduced.sv
