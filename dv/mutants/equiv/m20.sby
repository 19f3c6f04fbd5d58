# Mutant m20 (reset value of rdd_rbk_step_q) against the original sequencer
[tasks]
full
reduced
triple
triple_reduced

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc yices

[script]
full: read_slang -I . -I full --top m20_miter rdd_rst_stage.v rdd_rbk.v rdd_rbk_m20.v m20_miter.sv
reduced: read_slang -I . -I reduced --top m20_miter rdd_rst_stage.v rdd_rbk.v rdd_rbk_m20.v m20_miter.sv
triple: read_slang -I . -I full -D RDD_TRIPLE --top m20_miter rdd_rst_stage.v rdd_rbk.v rdd_rbk_m20.v m20_miter.sv
triple_reduced: read_slang -I . -I reduced -D RDD_TRIPLE --top m20_miter rdd_rst_stage.v rdd_rbk.v rdd_rbk_m20.v m20_miter.sv
prep -top m20_miter
flatten
memory_map

[files]
../../../rtl/lib/rdd_rst_stage.v
../../../rtl/include/rdd_defs.vh
full/rdd_cfg.vh ../../../rtl/include/full/rdd_cfg.vh
reduced/rdd_cfg.vh ../../../rtl/include/reduced/rdd_cfg.vh
../../../rtl/rbk/rdd_rbk.v
rdd_rbk_m20.v
m20_miter.sv
