# Merging, release order and released bytes of rdd_vsb
[tasks]
prove
data
cover

[options]
prove: mode prove
prove: depth 1
data: mode prove
data: depth 1
cover: mode cover
cover: depth 24
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
~data: read_slang -I . --top rdd_vsb_merge_formal rdd_rst_stage.v rdd_ram_1r1w.v rdd_vsb_rec.v rdd_vsb_entries.v rdd_vsb_tail.v rdd_vsb_status.v rdd_vsb_rel.v rdd_vsb.v rdd_vsb_merge_formal.sv
data: read_slang -I . -D RDD_FORMAL_DATA --top rdd_vsb_merge_formal rdd_rst_stage.v rdd_ram_1r1w.v rdd_vsb_rec.v rdd_vsb_entries.v rdd_vsb_tail.v rdd_vsb_status.v rdd_vsb_rel.v rdd_vsb.v rdd_vsb_merge_formal.sv
prep -top rdd_vsb_merge_formal
flatten
memory_map

[files]
../rtl/lib/rdd_rst_stage.v
../rtl/include/rdd_defs.vh
../rtl/include/reduced/rdd_cfg.vh
../rtl/lib/rdd_ram_1r1w.v
../rtl/vsb/rdd_vsb_rec.v
../rtl/vsb/rdd_vsb_entries.v
../rtl/vsb/rdd_vsb_tail.v
../rtl/vsb/rdd_vsb_status.v
../rtl/vsb/rdd_vsb_rel.v
../rtl/vsb/rdd_vsb.v
rdd_vsb_merge_formal.sv
