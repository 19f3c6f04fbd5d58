# Static timing of one corner: setup (max) or hold (min) with its worst paths
set check $::env(RDD_CHECK)
set count $::env(RDD_PATHS)

foreach lib $::env(RDD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RDD_NETLIST)
link_design $::env(RDD_TOP)
read_sdc $::env(RDD_SDC)

# Before placement every unit's reset is one unbuffered net, so only data pins
# are timed here. Recovery and removal are checked in the layout flow.
set sta_recovery_removal_checks_enabled 0

# Path groups, reported separately
set data_inputs [all_inputs -no_clocks]
set groups {in2out in2reg reg2out reg2reg}
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name in2reg -from $data_inputs -to [all_registers -data_pins]
group_path -name reg2out -from [all_registers -clock_pins] -to [all_outputs]
group_path -name reg2reg -from [all_registers -clock_pins] -to [all_registers -data_pins]

# Flattened names start with the unit instance (u_rcm.u_free...)
proc unit_of {name} {
  if {[regexp {^u_([a-z]+)[./]} $name -> unit]} {
    return $unit
  }
  return top
}

# Logic depth counts the cell outputs after the launch point
proc path_depth {path} {
  set depth 0
  foreach point [lrange [get_property $path points] 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && [llength [get_cells -quiet -of_objects $pin]]} {
      incr depth
    }
  }
  return $depth
}

# Bus bits and register copies fold into one row
proc path_class {start end} {
  regsub -all {\[[0-9]+\]} "$start $end" {[*]} class
  regsub -all {\$_[A-Z0-9_]+_} $class {} class
  return $class
}

puts "RDD corner $::env(RDD_CORNER) check $check"
check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock -loops -generated_clocks
# Each search frees the paths of the one before
foreach group $groups {
  set group_paths [find_timing_paths -path_delay $check -path_group $group -group_path_count 1]
  if {[llength $group_paths]} {
    puts [format "RDD group %-8s %.1f" $group [get_property [lindex $group_paths 0] slack]]
  } else {
    puts [format "RDD group %-8s none" $group]
  }
}

set paths [find_timing_paths -path_delay $check -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  error "no constrained path"
}
set worst [get_property [lindex $paths 0] slack]
set total 0.0
set failing 0
foreach path $paths {
  set slack [get_property $path slack]
  if {$slack < 0} {
    set total [expr {$total + $slack}]
    incr failing
  }
}
puts [format "RDD endpoints %d" [llength $paths]]
puts [format "RDD worst %.1f" $worst]
puts [format "RDD tns %.1f" $total]
puts [format "RDD failing %d" $failing]
# Worst paths, one row per path class
proc path_table {name paths count} {
  puts "RDD $name table begin"
  puts [format "%-3s %8s %5s %5s %-5s %-5s %s -> %s" "#" slack depth paths from to startpoint endpoint]
  set rows {}
  array set seen {}
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set class [path_class $start $end]
    if {[info exists seen($class)]} {
      incr seen($class)
      continue
    }
    if {[llength $rows] >= $count} {
      continue
    }
    set seen($class) 1
    lappend rows [list $class [get_property $path slack] [path_depth $path] $start $end]
  }
  set rank 0
  foreach row $rows {
    lassign $row class slack depth start end
    incr rank
    puts [format "%-3d %8.1f %5d %5d %-5s %-5s %s -> %s" $rank $slack $depth $seen($class) \
      [unit_of $start] [unit_of $end] $start $end]
  }
  puts "RDD $name table end"
}

path_table path $paths $count
set paths [find_timing_paths -path_delay $check -path_group reg2reg -group_path_count 20000 \
  -endpoint_path_count 1 -sort_by_slack]
path_table reg2reg $paths 15

report_checks -path_delay $check -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $::env(RDD_DETAIL)
