# Mutant m34 (reset value of vec_h1) against the original hold pipeline and comparator
[tasks]
dual
triple

[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
dual: read_slang -I . -I full --top m34_miter rdd_rst_stage.v rdd_stg_hold.v rdd_stg_hold_m34.v rdd_vote3.v rdd_cmp.v m34_miter.sv
triple: read_slang -I . -I full -D RDD_TRIPLE --top m34_miter rdd_rst_stage.v rdd_stg_hold.v rdd_stg_hold_m34.v rdd_vote3.v rdd_cmp.v m34_miter.sv
prep -top m34_miter
flatten
memory_map

[files]
../../../rtl/lib/rdd_rst_stage.v
../../../rtl/lib/rdd_vote3.v
../../../rtl/include/rdd_defs.vh
full/rdd_cfg.vh ../../../rtl/include/full/rdd_cfg.vh
../../../rtl/stg/rdd_stg_hold.v
../../../rtl/cmp/rdd_cmp.v
rdd_stg_hold_m34.v
m34_miter.sv
