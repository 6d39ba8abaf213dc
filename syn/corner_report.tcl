# Routing and worst slack at every corner, one figure a line

set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open $::env(REPORTS_DIR)/corners.rpt w]
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"
puts $report "instances [llength [$block getInsts]]"
puts $report "design_area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"

# Worst slack and total negative slack in picoseconds at each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $delay] * 1e12}]
    if {$worst > 1e12} {
      set worst none
    } else {
      set worst [format %.1f $worst]
    }
    puts $report "$corner $check worst $worst total [format %.1f $total]"
  }
}

# Crossings, under the limits of the constraints. For each direction we write
# the path with the least slack, its required time as the limit, and how many
# endpoints fail, whether the crossing ends at a flop or at a port of the unit.
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
puts $report "clocks [lsort $clocks]"
if {[lsearch $clocks clk_pkt] >= 0 && [lsearch $clocks clk_radio] >= 0} {
  foreach {from to} {clk_pkt clk_radio clk_radio clk_pkt} {
    set ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $report "crossing $from $to none"
      continue
    }
    set end [lindex $ends 0]
    set failing 0
    foreach path [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
      if {[$path slack] < 0} {
        incr failing
      }
    }
    puts $report [format "crossing %s %s arrival %.1f limit %.1f slack %.1f failing %d end %s" \
      $from $to [expr {[$end data_arrival_time] * 1e12}] [expr {[$end data_required_time] * 1e12}] \
      [expr {[$end slack] * 1e12}] $failing [get_full_name [[$end path] pin]]]
  }
}
close $report
