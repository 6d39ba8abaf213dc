# Timing constraints of bby_top and of its units laid out alone

# Periods in ps, the time unit of the ASAP7 libraries (600 MHz and 491.52 MHz)
set pkt_period [expr {1e6 / 600.0}]
set radio_period [expr {1e6 / 491.52}]

# Port budgets as shares of the period. An output changes no earlier than 0.02
# of the period after its clock, while an input may change right at the clock,
# so the clock may reach a receiving unit up to 0.02 of the period later than
# the sending one. The flop's own clock-to-output delay covers most of the
# output minimum at the fast corner.
set input_max_share 0.30
set input_min_share 0.0
set output_max_share 0.30
set output_min_share -0.02

# Design name, which synthesis gives as an object
set design [current_design]
if {![string match bby_* $design]} {
  set design [get_name $design]
}
regsub {__[0-9a-f]+$} $design {} design

# Ports of each domain, by name pattern. A crossing port is listed under the
# clock that its delays name: the receiving clock for an output, and the
# sending clock for an input whose flops are on the other clock. A crossing
# port that also has loads on its own side is listed in shared_ports and keeps
# its normal budget as well.
set clock_ports {clk_pkt_i clk_radio_i clk_i}
set pkt_crossing {}
set radio_crossing {}
set shared_ports {}
if {$design eq "bby_top"} {
  set pkt_ports {mac0_* mac1_* psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
    prdata_o pready_o pslverr_o irq_o}
  set radio_ports {frame_pulse_i tod_sec_i tod_nsec_i duc_valid_o duc_i_o duc_q_o}
  set async_resets {rst_pkt_ni rst_radio_ni}
} elseif {$design eq "bby_cdc"} {
  set pkt_ports {rst_pkt_ni fifo_wr_* fifo_free_o run_ack_pkt_o time_now_o epoch_o
    tod_sec_o tod_nsec_o period_value_i period_update_i frame_load_value_i frame_load_update_i
    update_busy_o radio_event_o radio_in_reset_o}
  set radio_ports {rst_radio_ni fifo_rd_valid_o fifo_rd_ready_i fifo_flush_i run_radio_o
    radio_cycle_i radio_frame_i radio_period_i radio_frame_start_i tod_sec_i tod_nsec_i
    radio_event_i pkt_in_reset_o period_radio_o period_radio_valid_o frame_load_radio_o
    frame_load_radio_valid_o switch_arm_radio_o}
  set pkt_crossing {run_pkt_i switch_arm_pkt_i}
  set radio_crossing {fifo_rd_word_o run_ack_radio_i}
  set async_resets {}
} elseif {$design eq "bby_csr"} {
  set pkt_ports *
  set radio_ports {}
  set radio_crossing {stream_cfg_o switch_cfg_o switch_frame_o switch_armed_o coef_o tap_count_o}
  set shared_ports {stream_cfg_o switch_cfg_o switch_frame_o switch_armed_o}
  set async_resets {}
} elseif {$design eq "bby_playout"} {
  set pkt_ports *
  set radio_ports {}
  set radio_crossing {radio_run_o}
  set async_resets {}
} elseif {$design eq "bby_align"} {
  set pkt_ports {}
  set radio_ports *
  set pkt_crossing {run_ack_o}
  set async_resets {}
} elseif {[lsearch -exact {bby_timebase bby_src} $design] >= 0} {
  set pkt_ports {}
  set radio_ports *
  set async_resets {}
} else {
  set pkt_ports *
  set radio_ports {}
  set async_resets {}
}

# Clocks. A unit of one clock that has crossing ports gets the other clock as
# a virtual clock, so that the crossing part of its ports is timed.
set virtual_clocks {}
if {[llength [get_ports -quiet clk_i]]} {
  if {$radio_ports eq "*"} {
    create_clock -name clk_radio -period $radio_period [get_ports clk_i]
    if {[llength $pkt_crossing]} {
      create_clock -name clk_pkt -period $pkt_period
      lappend virtual_clocks clk_pkt
    }
  } else {
    create_clock -name clk_pkt -period $pkt_period [get_ports clk_i]
    if {[llength $radio_crossing]} {
      create_clock -name clk_radio -period $radio_period
      lappend virtual_clocks clk_radio
    }
  }
} else {
  create_clock -name clk_pkt -period $pkt_period [get_ports clk_pkt_i]
  create_clock -name clk_radio -period $radio_period [get_ports clk_radio_i]
}

# The two clocks come from independent oscillators, so no phase relation holds
# between them. Every path from one to the other is held to one period of the
# receiving clock from clock pin to data pin, so that the bits of a Gray count
# or of a stored word arrive within one cycle of each other, and hold is not
# timed. The configuration paths, which could go untimed, take the same limit.
# The clocks must not be put in asynchronous groups as well, because the
# timing engine of the layout then drops these limits.
if {[llength [get_clocks -quiet clk_pkt]] && [llength [get_clocks -quiet clk_radio]]} {
  foreach {from to period} [list clk_pkt clk_radio $radio_period clk_radio clk_pkt $pkt_period] {
    set_max_delay $period -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to]
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# A unit laid out alone faces registers of its neighbours, which hang on the
# same clock tree. Its port delays therefore count from the clock at one of its
# own flops (the first by name), so that the tree's insertion delay is seen on
# both sides once the clock is propagated. Ports of bby_top count from the
# clock at the pad.
proc reference_flop {design clock} {
  if {$design eq "bby_top"} {
    return {}
  }
  set first {}
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if {[string match */CLK $name] && ($first eq {} || [string compare $name $first_name] < 0)} {
      set first $pin
      set first_name $name
    }
  }
  if {$first eq {}} {
    return {}
  }
  return [list -reference_pin $first]
}

# Ports matching a list of patterns, less those whose name without its bit
# index is in skip
proc timed_ports {patterns skip} {
  set found {}
  foreach port [get_ports -quiet $patterns] {
    regsub {(\[[0-9]+\])+$} [get_name $port] {} base
    if {[lsearch -exact $skip $base] < 0} {
      lappend found $port
    }
  }
  return $found
}

# Port delays. A port of a crossing that leaves the unit gets a split budget:
# the sending unit keeps input_max_share of the receiving clock's period, which
# is what the receiving unit's own input delay leaves for it, so the two parts
# together stay within the period. A shared port adds the crossing delays
# beside its normal ones.
set skip [concat $clock_ports $async_resets]
foreach name [concat $pkt_crossing $radio_crossing] {
  if {[lsearch -exact $shared_ports $name] < 0} {
    lappend skip $name
  }
}
set periods [list clk_pkt $pkt_period clk_radio $radio_period]
foreach {clock other normal crossing} [list clk_pkt clk_radio $pkt_ports $pkt_crossing \
  clk_radio clk_pkt $radio_ports $radio_crossing] {
  if {$normal eq {} && $crossing eq {}} {
    continue
  }
  set period [dict get $periods $clock]
  set reference {}
  if {[lsearch -exact $virtual_clocks $clock] < 0} {
    set reference [reference_flop $design $clock]
  }
  foreach kind {normal crossing} {
    if {$kind eq "normal"} {
      set input_max [expr {$input_max_share * $period}]
      set output_max [expr {$output_max_share * $period}]
      set ports [timed_ports $normal $skip]
    } else {
      set input_max [expr {$input_max_share * [dict get $periods $other]}]
      set output_max [expr {(1.0 - $input_max_share) * $period}]
      set ports [timed_ports $crossing $clock_ports]
    }
    set groups [dict create]
    foreach port $ports {
      regsub {(\[[0-9]+\])+$} [get_name $port] {} base
      set added [expr {$kind eq "crossing" && [lsearch -exact $shared_ports $base] >= 0}]
      dict lappend groups "[get_property $port direction] $added" $port
    }
    dict for {group members} $groups {
      lassign $group direction added
      set extra {}
      if {$added} {
        set extra -add_delay
      }
      if {$direction eq "input"} {
        set_input_delay -clock $clock {*}$reference {*}$extra -max $input_max $members
        set_input_delay -clock $clock {*}$reference {*}$extra \
          -min [expr {$input_min_share * $period}] $members
      } else {
        set_output_delay -clock $clock {*}$reference {*}$extra -max $output_max $members
        set_output_delay -clock $clock {*}$reference {*}$extra \
          -min [expr {$output_min_share * $period}] $members
      }
    }
  }
}

# The chip resets reach only the reset synchronizers, which assert at once and
# release on their own clock, so no path from these ports is timed. The
# synchronized resets are timed from the synchronizer to every flop once the
# layout has buffered them.
if {[llength $async_resets]} {
  set_false_path -from [get_ports $async_resets]
}
