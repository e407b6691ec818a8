# Routed timing at each corner, run by make run in the flow's environment
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Cells between launch and capture, not counting the launching flop
proc path_levels {path_end} {
  set levels 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} { continue }
    if {[get_property $pin direction] == "output"} { incr levels }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr levels -1
  }
  return $levels
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Slack by corner
set failing {}
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set wns [sta::worst_slack_scene $scene $min_max]
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $report "${check}_wns $corner [sta::format_time $wns 1]"
    puts $report "${check}_tns $corner [sta::format_time $tns 1]"
    if {$wns < 0} {
      lappend failing $corner $check $min_max
    }
  }
}

# Unrouted nets
# A signal net with two or more terminals and no wire was left by the router.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] == "POWER" || [$net getSigType] == "GROUND"} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] == "NULL"} { incr unrouted }
}
puts $report "unrouted_nets $unrouted"

# Failing paths
foreach {corner check min_max} $failing {
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner \
      -group_path_count 20 -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
    set slack [get_property $path_end slack]
    puts $report [format "path %s %s %.1f %d %s %s" $corner $check $slack \
      [path_levels $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
}
close $report
