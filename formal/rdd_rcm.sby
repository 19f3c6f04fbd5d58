# Slot ownership, exclusive free supply and leak bound of rdd_rcm with rdd_cps, reduced build
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 20
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top rdd_rcm_formal rdd_rst_stage.v rdd_ram_sp.v rdd_rcm_matrix.v rdd_rcm_free.v rdd_rcm_ffs.v rdd_rcm_queue.v rdd_rcm_pick.v rdd_rcm_grant.v rdd_rcm.v rdd_secded_enc.v rdd_secded_dec.v rdd_cps_maps.v rdd_cps_bank.v rdd_cps_pool.v rdd_cps.v rdd_rcm_formal.sv
prep -top rdd_rcm_formal
flatten
memory_map

[files]
../rtl/lib/rdd_rst_stage.v
../rtl/include/rdd_defs.vh
../rtl/include/reduced/rdd_cfg.vh
../rtl/lib/rdd_ram_sp.v
../rtl/rcm/rdd_rcm_matrix.v
../rtl/rcm/rdd_rcm_free.v
../rtl/rcm/rdd_rcm_ffs.v
../rtl/rcm/rdd_rcm_queue.v
../rtl/rcm/rdd_rcm_pick.v
../rtl/rcm/rdd_rcm_grant.v
../rtl/rcm/rdd_rcm.v
../rtl/cps/rdd_secded_enc.v
../rtl/cps/rdd_secded_dec.v
../rtl/cps/rdd_cps_maps.v
../rtl/cps/rdd_cps_bank.v
../rtl/cps/rdd_cps_pool.v
../rtl/cps/rdd_cps.v
rdd_rcm_formal.sv
