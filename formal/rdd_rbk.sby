# Rollback reaches resume within its fixed length, acknowledge waits excluded
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -I . --top rdd_rbk_formal rdd_rst_stage.v rdd_rbk.v rdd_rbk_formal.sv
prep -top rdd_rbk_formal
flatten
memory_map

[files]
../rtl/lib/rdd_rst_stage.v
../rtl/include/rdd_defs.vh
../rtl/include/reduced/rdd_cfg.vh
../rtl/rbk/rdd_rbk.v
rdd_rbk_formal.sv
