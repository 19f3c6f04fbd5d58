# Whole-design elaboration check: no latch, no combinational loop, no undriven or multiply driven net, and the reset structure
read_verilog -lib rtl/macros/blackbox.v
read_slang -f rtl/full.f --top rdd_top
hierarchy -check -top rdd_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert

# Reset structure
# The synchronizer output reaches only the eleven unit reset stages. With the raw rst_n and the
# synchronizer output the flops use 13 reset nets, so every other flop hangs on a stage.
select -assert-count 11 w:u_rst_sync.sync_q %x:+[ALOAD] t:$aldff %i
select -assert-count 13 t:$aldff %x:+[ALOAD] t:$aldff %d
