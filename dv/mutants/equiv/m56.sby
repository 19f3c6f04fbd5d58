# Mutant m56 (reset value of ar_shown_q) against the original fabric master
[tasks]
dual
triple

[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc yices

[script]
dual: read_slang -I . -I full --top m56_miter rdd_fifo.v rdd_stg_fabric.v rdd_stg_fabric_m56.v m56_miter.sv
triple: read_slang -I . -I full -D RDD_TRIPLE --top m56_miter rdd_fifo.v rdd_stg_fabric.v rdd_stg_fabric_m56.v m56_miter.sv
prep -top m56_miter
flatten
memory_map

[files]
../../../rtl/lib/rdd_fifo.v
../../../rtl/include/rdd_defs.vh
full/rdd_cfg.vh ../../../rtl/include/full/rdd_cfg.vh
../../../rtl/stg/rdd_stg_fabric.v
rdd_stg_fabric_m56.v
m56_miter.sv
