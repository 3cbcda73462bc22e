set results $::env(RESULTS_DIR)
set failures {}

# LIBRARIES AND DESIGN
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

# ROUTING
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts [format "routed nets: %d of %d" [expr {$signal_nets - [llength $unrouted]}] $signal_nets]
if {[llength $unrouted] > 0} {
  lappend failures "[llength $unrouted] nets without wires, such as [lindex $unrouted 0]"
}

# ROUTER DRC
set drc_count 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set stream [open $drc_file]
  foreach line [split [read $stream] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $stream
} else {
  lappend failures "no router DRC report"
}
puts "router DRC violations: $drc_count"
if {$drc_count > 0} {
  lappend failures "$drc_count router DRC violations"
}

# TIMING BY CORNER
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
    if {$path eq ""} {
      lappend failures "$corner $check: no constrained path"
      continue
    }
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set failing [llength [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.0001]]
    puts [format "%s %s worst slack %.1f ps, %d failing ends, from %s to %s" \
      $corner $check $slack $failing $start $end]
    if {$slack < 0} {
      lappend failures "$corner $check slack $slack ps from $start to $end"
    }
  }
}

if {[llength $failures] > 0} {
  foreach failure $failures {
    puts "FAIL: $failure"
  }
  exit 1
}
puts "PASS: every net routed, no router DRC violation, setup and hold met at $::env(CORNERS)"
