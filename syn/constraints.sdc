# Redondo-DCLS timing constraints, shared by synthesis and layout (ASAP7, ps)
set clk_period 2220

create_clock -name clk -period $clk_period [get_ports clk]

# Core and fabric ports
# The cores, the fabric and the APB host sit on the same balanced clock tree
# as the block, so port delays are taken against the clock at one of our
# register clock pins. Once the tree is built their launch and capture edges
# then carry our insertion delay instead of none.
# On the long path we give them 40% of the period and keep 60% for our side.
# On the short path both sides use one figure, so a unit laid out alone holds
# its outputs exactly as long as its neighbours assume. 30 ps sits below the
# fastest clock-to-output of the netlist's flops at the fast corner
# (DFFASRHQNx1, 33.8 ps into a light load), which also bounds the cores' and
# the fabric's flops on this tree.
set io_max_in [expr {0.40 * $clk_period}]
set io_max_out [expr {0.40 * $clk_period}]
set io_min_hold 30
set io_min_in $io_min_hold
set io_min_out [expr {-$io_min_hold}]

set data_inputs [all_inputs -no_clocks]
set clock_ref [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -clock clk -reference_pin $clock_ref -max $io_max_in $data_inputs
set_input_delay -clock clk -reference_pin $clock_ref -min $io_min_in $data_inputs
set_output_delay -clock clk -reference_pin $clock_ref -max $io_max_out [all_outputs]
set_output_delay -clock clk -reference_pin $clock_ref -min $io_min_out [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# Reset input
# At the top rst_n only reaches the asynchronous inputs of the reset
# synchronizer, so it has no path to time and is cut. A unit laid out on its
# own gets the synchronized reset on rst_n, and there it only reaches the
# asynchronous pin of the unit's reset stage flop. That one recovery and
# removal check is timed against the input budget like any input, so no false
# path is set there. The unit's own reset tree starts at the stage flop and has
# a whole cycle.
if {[llength [get_cells -quiet u_rst_sync*]]} {
  set_false_path -from [get_ports rst_n]
}
