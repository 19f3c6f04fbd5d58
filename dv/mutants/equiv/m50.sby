# Mutant m50 (reset value of the pending store flags) against the original tracker
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I . --top m50_miter rdd_ivl_track.v rdd_ivl_track_m50.v m50_miter.sv
prep -top m50_miter
flatten

[files]
../../../rtl/include/rdd_defs.vh
../../../rtl/include/full/rdd_cfg.vh
../../../rtl/ivl/rdd_ivl_track.v
rdd_ivl_track_m50.v
m50_miter.sv
