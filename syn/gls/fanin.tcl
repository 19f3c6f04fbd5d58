# Flops, macros and inputs in the fan-in of each output port named in RDD_PORTS
foreach lib $::env(RDD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RDD_NETLIST)
link_design rdd_top

foreach port $::env(RDD_PORTS) {
  foreach pin [get_fanin -to [get_ports $port] -startpoints_only -flat] {
    set cells [get_cells -quiet -of_objects $pin]
    if {[llength $cells] == 0} {
      puts "FANIN $port port [get_full_name $pin]"
    } else {
      puts "FANIN $port [get_property $cells ref_name] [get_full_name $cells]"
    }
  }
}
puts "FANIN end"
