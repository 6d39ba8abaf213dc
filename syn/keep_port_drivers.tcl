# Floorplan hook of the units laid out with their hierarchy kept

source [file join [file dirname [info script]] data_pins_only.tcl]

# A submodule output that no other submodule reads leaves its driver without
# a load, and so does a submodule input bit that the submodule's own logic
# never reads. The floorplan step removes such dead logic, and with the
# hierarchy kept the port then stays in the netlist with nothing driving it,
# which the equivalence checker refuses. We mark these drivers dont_touch, so
# they stay.
set block [ord::get_db_block]
set kept 0
foreach net [$block getNets] {
  if {[llength [$net getBTerms]] > 0} {
    continue
  }
  set drivers {}
  set loads 0
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      lappend drivers $iterm
    } else {
      incr loads
    }
  }
  if {[llength $drivers] != 1} {
    continue
  }
  set modnet [[lindex $drivers 0] getModNet]
  if {$modnet eq "NULL" || $modnet eq ""} {
    continue
  }

  # Unloaded net at a module port, or a net into a submodule input that
  # nothing inside the submodule reads
  set keep [expr {$loads == 0 && ([llength [$modnet getModBTerms]] > 0
                                  || [llength [$modnet getModITerms]] > 0)}]
  foreach moditerm [$modnet getModITerms] {
    set child [$moditerm getChildModBTerm]
    if {$child eq "NULL" || $child eq ""} {
      continue
    }
    set inner [$child getModNet]
    if {$inner eq "NULL" || $inner eq ""
        || ([llength [$inner getITerms]] == 0 && [llength [$inner getModITerms]] == 0)} {
      set keep 1
    }
  }
  if {$keep} {
    set_dont_touch [[[lindex $drivers 0] getInst] getName]
    incr kept
  }
}
puts "keep_port_drivers: $kept drivers of unread submodule ports kept"
