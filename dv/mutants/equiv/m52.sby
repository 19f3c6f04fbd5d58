# Mutant m52 (reset value of the restore read value) against the original pool, reduced build
[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top m52_miter rdd_secded_enc.v rdd_secded_dec.v rdd_ram_sp.v rdd_cps_bank.v rdd_cps_pool.v rdd_cps_pool_m52.v m52_miter.sv
prep -top m52_miter
flatten

[files]
../../../rtl/include/rdd_defs.vh
../../../rtl/include/reduced/rdd_cfg.vh
../../../rtl/lib/rdd_ram_sp.v
../../../rtl/cps/rdd_secded_enc.v
../../../rtl/cps/rdd_secded_dec.v
../../../rtl/cps/rdd_cps_bank.v
../../../rtl/cps/rdd_cps_pool.v
rdd_cps_pool_m52.v
m52_miter.sv
