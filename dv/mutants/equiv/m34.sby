# Mutant m34 (reset value of vec_h1) against the original hold pipeline and comparator
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -I . --top m34_miter rdd_rst_stage.v rdd_stg_hold.v rdd_stg_hold_m34.v rdd_cmp.v m34_miter.sv
prep -top m34_miter
flatten
memory_map

[files]
../../../rtl/lib/rdd_rst_stage.v
../../../rtl/include/rdd_defs.vh
../../../rtl/include/full/rdd_cfg.vh
../../../rtl/stg/rdd_stg_hold.v
../../../rtl/cmp/rdd_cmp.v
rdd_stg_hold_m34.v
m34_miter.sv
