# rdd_sig against the reference copy that formal/sig_equiv.sh takes from a revision
[tasks]
dual
triple

[options]
mode prove

[engines]
abc scorr -C 100000; pdr

[script]
dual: read_slang -I . --top rdd_sig_equiv rdd_rst_stage.v rdd_vote3.v rdd_sig_acc.v rdd_sig.v rdd_sig_acc_ref.v rdd_sig_ref.v rdd_sig_equiv.sv
triple: read_slang -I . -D RDD_TRIPLE --top rdd_sig_equiv rdd_rst_stage.v rdd_vote3.v rdd_sig_acc.v rdd_sig.v rdd_sig_acc_ref.v rdd_sig_ref.v rdd_sig_equiv.sv
prep -top rdd_sig_equiv
flatten

[files]
../rtl/lib/rdd_rst_stage.v
../rtl/lib/rdd_vote3.v
../rtl/include/rdd_defs.vh
../rtl/include/full/rdd_cfg.vh
../rtl/sig/rdd_sig.v
dual: $RDD_SIG_COPIES/rdd_sig_acc.v
triple: ../rtl/sig/rdd_sig_acc.v
$RDD_SIG_COPIES/rdd_sig_acc_ref.v
$RDD_SIG_COPIES/rdd_sig_ref.v
rdd_sig_equiv.sv
