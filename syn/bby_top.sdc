# Timing constraints of bby_top and of its units laid out alone

# Periods in ps, the time unit of the ASAP7 libraries
set pkt_period 1667
set radio_period 2035

# Port budgets as shares of the period
set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_min_share 0.0

# Design name, which synthesis gives as an object
set design [current_design]
if {![string match bby_* $design]} {
  set design [get_name $design]
}
regsub {__[0-9a-f]+$} $design {} design

# Ports of each domain, by name pattern
set clock_ports {clk_pkt_i clk_radio_i clk_i}
if {$design eq "bby_top"} {
  set pkt_ports {mac0_* mac1_* psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
    prdata_o pready_o pslverr_o irq_o}
  set radio_ports {frame_pulse_i tod_sec_i tod_nsec_i duc_valid_o duc_i_o duc_q_o}
  set async_resets {rst_pkt_ni rst_radio_ni}
} elseif {$design eq "bby_cdc"} {
  set pkt_ports {rst_pkt_ni fifo_wr_* fifo_free_o run_pkt_i run_ack_pkt_o time_now_o epoch_o
    tod_sec_o tod_nsec_o period_value_i period_update_i frame_load_value_i frame_load_update_i
    update_busy_o radio_event_o radio_in_reset_o switch_arm_pkt_i}
  set radio_ports {rst_radio_ni fifo_rd_* fifo_flush_i run_radio_o run_ack_radio_i radio_cycle_i
    radio_frame_i radio_period_i radio_frame_start_i tod_sec_i tod_nsec_i radio_event_i
    pkt_in_reset_o period_radio_o period_radio_valid_o frame_load_radio_o
    frame_load_radio_valid_o switch_arm_radio_o}
  set async_resets {}
} elseif {[lsearch -exact {bby_timebase bby_src bby_align} $design] >= 0} {
  set pkt_ports {}
  set radio_ports *
  set async_resets {}
} else {
  set pkt_ports *
  set radio_ports {}
  set async_resets {}
}

# Clocks
if {[llength [get_ports -quiet clk_i]]} {
  if {$radio_ports eq "*"} {
    create_clock -name clk_radio -period $radio_period [get_ports clk_i]
  } else {
    create_clock -name clk_pkt -period $pkt_period [get_ports clk_i]
  }
} else {
  create_clock -name clk_pkt -period $pkt_period [get_ports clk_pkt_i]
  create_clock -name clk_radio -period $radio_period [get_ports clk_radio_i]
}

# The two clocks come from independent oscillators, so no phase relation holds
# between them. Every signal that crosses goes through bby_cdc, whose
# synchronizers, Gray counts and held handshakes make the crossing safe
# without a timed path (doc/cdc.rst lists each one).
if {[llength [get_clocks -quiet clk_pkt]] && [llength [get_clocks -quiet clk_radio]]} {
  set_clock_groups -asynchronous -group [get_clocks clk_pkt] -group [get_clocks clk_radio]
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

# Port delays
foreach {clock period patterns} [list clk_pkt $pkt_period $pkt_ports clk_radio $radio_period $radio_ports] {
  if {$patterns eq {}} {
    continue
  }
  set reference [reference_flop $design $clock]
  set inputs {}
  set outputs {}
  foreach port [get_ports $patterns] {
    set name [get_name $port]
    if {[lsearch -exact $clock_ports $name] >= 0 || [lsearch -exact $async_resets $name] >= 0} {
      continue
    }
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs]} {
    set_input_delay -clock $clock {*}$reference -max [expr {$input_max_share * $period}] $inputs
    set_input_delay -clock $clock {*}$reference -min [expr {$input_min_share * $period}] $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock {*}$reference -max [expr {$output_max_share * $period}] $outputs
    set_output_delay -clock $clock {*}$reference -min [expr {$output_min_share * $period}] $outputs
  }
}

# The chip resets reach only the reset synchronizers, which assert at once and
# release on their own clock, so no path from these ports is timed. The
# synchronized resets are timed from the synchronizer to every flop once the
# layout has buffered them.
if {[llength $async_resets]} {
  set_false_path -from [get_ports $async_resets]
}
