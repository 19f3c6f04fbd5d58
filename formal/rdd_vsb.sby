# Ordered, verified, exactly-once release of rdd_vsb
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 32
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top rdd_vsb_formal rdd_rst_stage.v rdd_ram_1r1w.v rdd_vsb_rec.v rdd_vsb_entries.v rdd_vsb_tail.v rdd_vsb_status.v rdd_vsb_rel.v rdd_vsb.v rdd_vsb_formal.sv
prep -top rdd_vsb_formal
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
rdd_vsb_formal.sv
