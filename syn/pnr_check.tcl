# Sign-off checks of a routed layout: routing, router DRC, slack at both corners
# against the project SDC
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb rdd_check.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RDD_SPEF)

set failed 0
proc verdict {ok text} {
  global failed
  if {$ok} {
    puts "PASS $text"
  } else {
    puts "FAIL $text"
    set failed 1
  }
}

puts "RDD check begin"
set block [ord::get_db_block]
set cells [llength [$block getInsts]]
puts "instances $cells"

# Unrouted signal nets
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
verdict [expr {$unrouted == 0}] "routed nets: $unrouted of $signal_nets signal nets unrouted"

# Router DRC count from the detailed routing log
set drc -1
set route_log [open $::env(LOG_DIR)/5_2_route.log]
foreach line [split [read $route_log] "\n"] {
  if {[regexp {Number of violations = ([0-9]+)} $line -> count]} {
    set drc $count
  }
}
close $route_log
verdict [expr {$drc == 0}] "router DRC violations: $drc"

# Setup and hold at each corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set paths [find_timing_paths -scenes $corner -path_delay $check -group_path_count 100000 \
      -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      verdict 0 "$corner $check: no constrained path"
      continue
    }
    set worst_path [lindex $paths 0]
    set worst [get_property $worst_path slack]
    set worst_from [get_full_name [get_property $worst_path startpoint]]
    set worst_to [get_full_name [get_property $worst_path endpoint]]
    set total 0.0
    set failing 0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    set name [expr {$check eq "max" ? "setup" : "hold"}]
    verdict [expr {$worst >= 0}] [format "%s %s: WNS %.1f ps, TNS %.1f ps, %d failing endpoints, worst %s -> %s" \
      $corner $name $worst $total $failing $worst_from $worst_to]
  }
}

puts "RDD check end"
