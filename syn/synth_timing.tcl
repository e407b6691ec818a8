# Pre-placement timing of the hierarchical netlist at one corner
#
# MTOE_TOP names the top module when the netlist holds one unit alone.
set top mtoe_top
if {[info exists ::env(MTOE_TOP)]} {
  set top $::env(MTOE_TOP)
}

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)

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

proc path_line {label path_end} {
  return [format "%s %s %.1f %d %s %s" $label $::env(CORNER) \
    [get_property $path_end slack] [path_levels $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

set corner $::env(CORNER)
puts "setup_wns $corner [sta::format_time [sta::worst_slack_cmd max] 1]"
puts "setup_tns $corner [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts "hold_wns $corner [sta::format_time [sta::worst_slack_cmd min] 1]"

# Endpoints by unit
# Flop data pins and macro inputs, grouped by the unit instance that holds
# them, or all in one group for a unit alone. Output ports form their own
# group.
set endpoints [dict create]
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
set pins [concat [all_registers -edge_triggered -data_pins] \
  [get_pins -of_objects $macros -filter "direction == input"]]
foreach pin $pins {
  if {$top eq "mtoe_top"} {
    set name [get_full_name $pin]
    set unit [string range [lindex [split $name /] 0] 2 end]
  } else {
    set unit [string range $top 5 end]
  }
  dict lappend endpoints $unit $pin
}
dict set endpoints outputs [all_outputs]

puts "worst setup path by unit: slack (ps), levels, start, end"
foreach unit [lsort [dict keys $endpoints]] {
  set path_end [lindex [find_timing_paths -path_delay max \
    -to [dict get $endpoints $unit] -group_path_count 1] 0]
  if {$path_end ne ""} {
    puts [path_line "unit_path $unit" $path_end]
  }
}

puts "worst setup paths: slack (ps), levels, start, end"
foreach path_end [find_timing_paths -path_delay max -group_path_count 10 \
    -endpoint_path_count 1 -sort_by_slack] {
  puts [path_line path $path_end]
}

report_checks -path_delay max -group_path_count 3 -digits 1
report_checks -path_delay min -group_path_count 1 -digits 1
