# Triple build: a resynchronization or rollback reaches resume in its fixed length, and halt or busy covers it
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 40
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -I . -D RDD_TRIPLE --top rdd_rbk_formal rdd_rst_stage.v rdd_rbk.v rdd_rbk_formal.sv
prep -top rdd_rbk_formal
flatten
memory_map

[files]
../rtl/lib/rdd_rst_stage.v
../rtl/include/rdd_defs.vh
../rtl/include/reduced/rdd_cfg.vh
../rtl/rbk/rdd_rbk.v
rdd_rbk_formal.sv
