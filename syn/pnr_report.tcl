# Sign-off figures of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

proc figure {name value} {
  puts "pnr: figure $name $value"
}

set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]

# Count the cells and their area, leaving out fill, tap and end cells
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]
figure cells $cells
figure area [format %.1f $area]
figure utilization [format %.1f [expr {100.0 * $area / $core_area}]]

# Sum the routed wire and count signal nets left without one
set wire_length 0
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  set wire [$net getWire]
  if {$wire eq "NULL"} {
    incr unrouted
    continue
  }
  incr wire_length [$wire getLength]
}
figure nets $signal_nets
figure unrouted_nets $unrouted
figure wire_length [format %.0f [expr {double($wire_length) / $micron}]]

# Count the router's violations in its final report. A report that holds
# text but no violation line is not understood, so it gives no figure.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set report [read $channel]
  close $channel
  set violations [regexp -all -line {^\s*violation type:} $report]
  if {$violations > 0 || [string trim $report] eq ""} {
    figure drc $violations
  }
}

# Count the nets that still break an antenna rule
figure antenna [check_antennas]

# Period of the clock that the layout was timed at
figure clock_period [format %.1f [get_property [get_clocks i_clk] period]]

# Worst slack of each check at each corner, rounded down, so that a slack
# just below zero never prints as zero
proc slack_figure {slack} {
  return [format %.1f [expr {floor($slack * 10.0) / 10.0}]]
}
foreach corner $::env(CORNERS) {
  figure setup_$corner [slack_figure [worst_slack -max -corner $corner]]
  figure hold_$corner [slack_figure [worst_slack -min -corner $corner]]
}

# Worst setup and hold path of the sign-off corners
report_checks -path_delay max -corner WC -format end -group_path_count 5
report_checks -path_delay min -corner BC -format end -group_path_count 5
report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -digits 1
