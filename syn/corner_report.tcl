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
# Crossings are untimed under the clock groups. For this report only, the
# groups give way to a limit of one period of the receiving clock from clock
# pin to data pin, which is what doc/cdc.rst asks of the Gray counts and the
# FIFO storage, and the longest path each way is written out.
if {[llength [get_clocks -quiet clk_pkt]] && [llength [get_clocks -quiet clk_radio]]} {
  unset_clock_groups -asynchronous -all
  foreach {from to} {clk_pkt clk_radio clk_radio clk_pkt} {
    set period [get_property [get_clocks $to] period]
    set_max_delay $period -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
  foreach {from to} {clk_pkt clk_radio clk_radio clk_pkt} {
    set ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
      -group_path_count 1 -sort_by_slack]
    set line "crossing $from $to longest none"
    foreach end $ends {
      set arrival [expr {[$end data_arrival_time] * 1e12}]
      set slack [expr {[$end slack] * 1e12}]
      set line [format "crossing %s %s longest %.1f slack %.1f end %s" $from $to $arrival $slack \
        [get_full_name [[$end path] pin]]]
    }
    puts $report $line
  }
}
close $report
