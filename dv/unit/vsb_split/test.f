+incdir+rtl/include
+incdir+rtl/include/full
rtl/lib/rdd_rst_stage.v
rtl/macros/sim/fakeregfile_64x64.v
rtl/lib/rdd_ram_1r1w.v
-f rtl/vsb/files.f
rtl/stg/rdd_stg_lookup.v
dv/unit/vsb/tb_vsb_lookup.sv
dv/checkers/rdd_vsb_chk.sv
dv/checkers/rdd_vsb_props.sv
dv/unit/vsb_split/tb_vsb_split.sv
