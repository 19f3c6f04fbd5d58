# Replay log: no special request reaches the fabric twice, replays return their own result
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . --top rdd_rpl_formal rdd_rst_stage.v rdd_rpl.v rdd_rpl_formal.sv
prep -top rdd_rpl_formal
flatten
memory_map

[files]
../rtl/lib/rdd_rst_stage.v
../rtl/include/rdd_defs.vh
../rtl/include/reduced/rdd_cfg.vh
../rtl/rpl/rdd_rpl.v
rdd_rpl_formal.sv
