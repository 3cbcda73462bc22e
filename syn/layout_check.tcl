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

# CELLS
set block [ord::get_db_block]
set cells 0
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "CORE_SPACER"} {
    continue
  }
  incr cells
  if {[string match "hold*" [$inst getName]]} {
    incr hold_buffers
  }
}
puts [format "cells: %d without fill, %d of them hold buffers" $cells $hold_buffers]

# ROUTING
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
# Setup and hold leave out the asynchronous group, whose recovery and removal
# checks are reported below.
set data_groups {}
foreach group [sta::path_group_names] {
  if {$group ne "asynchronous"} {
    lappend data_groups $group
  }
}
if {$data_groups eq ""} {
  lappend failures "no path group besides the asynchronous one"
}
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set path [lindex [find_timing_paths -path_group $data_groups -path_delay $delay \
      -corner $corner -sort_by_slack] 0]
    if {$path eq ""} {
      lappend failures "$corner $check: no constrained path"
      continue
    }
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set failing [llength [find_timing_paths -path_group $data_groups -path_delay $delay \
      -corner $corner -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.0001]]
    puts [format "%s %s worst slack %.1f ps, %d failing ends, from %s to %s" \
      $corner $check $slack $failing $start $end]
    if {$slack < 0} {
      lappend failures "$corner $check slack $slack ps from $start to $end"
    }
  }
}

# CLOCK TREE
foreach corner $::env(CORNERS) {
  with_output_to_variable report {
    report_clock_latency -clock clk -corner $corner
  }
  set earliest {}
  set latest {}
  foreach line [split $report "\n"] {
    if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency\s*$} $line -> early late]} {
      lappend earliest $early
      lappend latest $late
    }
  }
  if {$earliest eq ""} {
    lappend failures "$corner: no clock tree latency"
    continue
  }
  puts [format "%s clock tree latency %.1f to %.1f ps" $corner \
    [tcl::mathfunc::min {*}$earliest] [tcl::mathfunc::max {*}$latest]]
}

# PORT DELAYS
# Every port but the clock needs a minimum and a maximum delay in the final
# constraints, rst_ni included.
set port_delays [dict create]
set stream [open $results/6_final.sdc]
foreach line [split [read $stream] "\n"] {
  if {[regexp {^set_(input|output)_delay .*-(min|max)\M.*\[get_ports (\{[^\}]+\}|[^\]]+)\]$} \
      $line -> direction bound port]} {
    dict lappend port_delays [string trim $port "{}"] $bound
  }
}
close $stream
set clock_port [get_name [get_property [get_clocks clk] sources]]
set undelayed {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_name $port]
  if {$name eq $clock_port} {
    continue
  }
  set bounds [expr {[dict exists $port_delays $name] ? [dict get $port_delays $name] : {}}]
  if {"min" ni $bounds || "max" ni $bounds} {
    lappend undelayed $name
  }
}
puts [format "port delays: %d ports without both bounds" [llength $undelayed]]
if {[llength $undelayed] > 0} {
  lappend failures "[llength $undelayed] ports without a minimum and a maximum delay, such as [lindex $undelayed 0]"
}

# RESET RELEASE
# Recovery and removal checks fall in the asynchronous path group. Every
# corner must have both, because rst_ni is no longer a false path here.
foreach corner $::env(CORNERS) {
  foreach {delay check} {max recovery min removal} {
    set path [lindex [find_timing_paths -path_group asynchronous -path_delay $delay \
      -corner $corner -sort_by_slack] 0]
    if {$path eq ""} {
      lappend failures "$corner $check: no checked path"
      continue
    }
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts [format "%s %s worst slack %.1f ps, from %s to %s" $corner $check $slack $start $end]
    if {$slack < 0} {
      lappend failures "$corner $check slack $slack ps from $start to $end"
    }
  }
}

# IR DROP
# The flow's final report runs the static IR analysis, and its worst drop per
# net is read from the report's log. It is printed only, because no limit has
# been set for it.
set ir_drops {}
set ir_file $::env(LOG_DIR)/6_report.log
if {[file exists $ir_file]} {
  set stream [open $ir_file]
  set net {}
  set corner {}
  foreach line [split [read $stream] "\n"] {
    regexp {^Net\s*:\s*(\S+)} $line -> net
    regexp {^Corner\s*:\s*(\S+)} $line -> corner
    if {[regexp {^Worstcase IR drop\s*:\s*(\S+)\s+V} $line -> drop]} {
      lappend ir_drops [format "%s %s %.1f mV" $corner $net [expr {$drop * 1000.0}]]
    }
  }
  close $stream
}
if {$ir_drops eq ""} {
  lappend failures "no IR drop in $ir_file"
} else {
  puts "IR drop worst: [join $ir_drops {, }]"
}

if {[llength $failures] > 0} {
  foreach failure $failures {
    puts "FAIL: $failure"
  }
  exit 1
}
puts "PASS: every net routed, no router DRC violation, setup, hold, recovery and removal met at $::env(CORNERS)"
