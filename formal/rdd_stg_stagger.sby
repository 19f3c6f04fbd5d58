# Exact two-cycle stagger of every core-side output of rdd_stg
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . -D RDD_FORMAL_STAGGER --top rdd_stg_formal rdd_rst_stage.v rdd_fifo.v rdd_stg_ret.v rdd_stg_bundle.v rdd_stg_hold.v rdd_stg_lookup.v rdd_stg_issue.v rdd_stg_chk_issue.v rdd_stg_inv.v rdd_stg_count.v rdd_stg_fabric.v rdd_stg.v rdd_stg_formal.sv
prep -top rdd_stg_formal
flatten
memory_map

[files]
../rtl/lib/rdd_rst_stage.v
../rtl/include/rdd_defs.vh
../rtl/include/reduced/rdd_cfg.vh
../rtl/lib/rdd_fifo.v
../rtl/stg/rdd_stg_ret.v
../rtl/stg/rdd_stg_bundle.v
../rtl/stg/rdd_stg_hold.v
../rtl/stg/rdd_stg_lookup.v
../rtl/stg/rdd_stg_issue.v
../rtl/stg/rdd_stg_chk_issue.v
../rtl/stg/rdd_stg_inv.v
../rtl/stg/rdd_stg_count.v
../rtl/stg/rdd_stg_fabric.v
../rtl/stg/rdd_stg.v
rdd_stg_formal.sv
