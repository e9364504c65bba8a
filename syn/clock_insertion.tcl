# =============================================================================
# clock_insertion.tcl : clock insertion delay of the register leaves
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
set_propagated_clock [get_clocks clk]

# Without parasitics the clock wires count as zero, which leaves out about half
# of the insertion delay of a large unit
estimate_parasitics -placement

proc fail {message} {
  puts stderr "error: $message"
  exit 1
}

# -----------------------------------------------------------------------------
# Register leaves
# -----------------------------------------------------------------------------
# The RAM tiles hang on the same tree but are left out, because a port of the
# unit never faces a tile.
set leaves {}
foreach pin [all_registers -clock clk -edge_triggered -clock_pins] {
  set inst [get_cells -of_objects $pin]
  if {[get_property $inst is_memory] || [get_property $inst is_macro]} {
    continue
  }
  lappend leaves $pin
}
if {[llength $leaves] == 0} {
  fail "no flip-flop clock pin on clk"
}

# -----------------------------------------------------------------------------
# Arrival per corner
# -----------------------------------------------------------------------------
# report_arrival is the only command that gives the arrival of one pin at one
# corner, so its line for the rising clock edge is read back. The least and
# the median are taken from the early arrival of each leaf and the greatest
# from its late arrival. The least at BC is the port clock latency of the SDC,
# and the greatest bounds the capture edge that an input hold check sees.
proc median {values} {
  set sorted [lsort -real $values]
  set count [llength $sorted]
  set middle [expr {$count / 2}]
  if {$count % 2} {
    return [lindex $sorted $middle]
  }
  return [expr {([lindex $sorted [expr {$middle - 1}]] + [lindex $sorted $middle]) / 2.0}]
}

set design [current_design]
set number {-?[0-9]+(?:\.[0-9]+)?}

foreach corner $::env(CORNERS) {
  set early {}
  set late {}
  foreach pin $leaves {
    sta::redirect_string_begin
    report_arrival -scene $corner -digits 2 $pin
    set text [sta::redirect_string_end]
    if {![regexp -line "^\\(clk \\^\\) r ($number):($number) " $text -> early_arrival late_arrival]} {
      fail "no rising clock arrival at [get_full_name $pin] for $corner"
    }
    lappend early $early_arrival
    lappend late $late_arrival
  }

  puts [format "clock_insertion %s %s leaves %d least %.1f median %.1f greatest %.1f" \
    $design $corner [llength $leaves] [tcl::mathfunc::min {*}$early] [median $early] \
    [tcl::mathfunc::max {*}$late]]
}
