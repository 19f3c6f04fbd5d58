# Mutant m17 (reset value of rd_is_pc_s1) against the original checkpoint store, reduced build
[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -I reduced --top m17_miter rdd_rst_stage.v rdd_ram_sp.v rdd_secded_enc.v rdd_secded_dec.v rdd_cps_bank.v rdd_cps_pool.v rdd_cps_maps.v rdd_cps.v rdd_cps_maps_m17.v rdd_cps_m17.v m17_miter.sv
prep -top m17_miter
flatten
memory_map

[files]
../../../rtl/lib/rdd_rst_stage.v
../../../rtl/lib/rdd_ram_sp.v
../../../rtl/include/rdd_defs.vh
reduced/rdd_cfg.vh ../../../rtl/include/reduced/rdd_cfg.vh
../../../rtl/cps/rdd_secded_enc.v
../../../rtl/cps/rdd_secded_dec.v
../../../rtl/cps/rdd_cps_bank.v
../../../rtl/cps/rdd_cps_pool.v
../../../rtl/cps/rdd_cps_maps.v
../../../rtl/cps/rdd_cps.v
rdd_cps_maps_m17.v
rdd_cps_m17.v
m17_miter.sv
