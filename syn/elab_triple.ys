# Whole-design elaboration check of the triple-core build: no latch, no combinational loop, no undriven or multiply driven net
read_verilog -lib rtl/macros/blackbox.v
read_slang -f rtl/triple.f --top rdd_top
hierarchy -check -top rdd_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
