# Redondo-DCLS timing constraints, shared by synthesis and layout (ASAP7, ps)
set clk_period 2220

create_clock -name clk -period $clk_period [get_ports clk]

# Core and fabric ports
# The cores, the fabric and the APB host sit on the same balanced clock tree
# as the block, so port delays are taken against the clock at one of our
# register clock pins. Once the tree is built their launch and capture edges
# then carry our insertion delay instead of none.
# On the long path we give them 40% of the period and keep 60% for our side.
# On the short path an input moves no earlier than the sender's fastest
# clock-to-output and route (5%), and an output must hold for the receiving
# flop's hold time (1%).
set io_max_in [expr {0.40 * $clk_period}]
set io_min_in [expr {0.05 * $clk_period}]
set io_max_out [expr {0.40 * $clk_period}]
set io_min_out [expr {-0.01 * $clk_period}]

set data_inputs [all_inputs -no_clocks]
set clock_ref [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock clk -reference_pin $clock_ref -max $io_max_in $data_inputs
set_input_delay -clock clk -reference_pin $clock_ref -min $io_min_in $data_inputs
set_output_delay -clock clk -reference_pin $clock_ref -max $io_max_out [all_outputs]
set_output_delay -clock clk -reference_pin $clock_ref -min $io_min_out [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Signature compare from registers
# sig_cmp_valid and sig_cmp_tag leave rdd_sig straight from its last pipeline
# registers, and sig_cmp_mismatch after one 64-bit compare of two registers.
# rdd_ivl passes them on to rdd_err in the cycle of a match (the target as the
# match leaves it), so a unit laid out alone would see the input and output
# budgets on one path. We give these inputs their real arrival instead: 10%
# of the period for the register outputs and 20% for the compare.
if {[llength [get_ports -quiet sig_cmp_tag*]]} {
  set_input_delay -clock clk -reference_pin $clock_ref -max [expr {0.10 * $clk_period}] \
    [get_ports {sig_cmp_valid sig_cmp_tag*}]
  set_input_delay -clock clk -reference_pin $clock_ref -max [expr {0.20 * $clk_period}] \
    [get_ports sig_cmp_mismatch]
}

# Reset input
# At the top rst_n only reaches the asynchronous inputs of the reset
# synchronizer, so it has no synchronous path to time. A unit laid out on its
# own gets the synchronized reset on rst_n, which is timed like any input.
if {[llength [get_cells -quiet u_rst_sync*]]} {
  set_false_path -from [get_ports rst_n]
}
