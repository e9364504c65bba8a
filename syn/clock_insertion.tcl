# =============================================================================
# clock_insertion.tcl : clock insertion delay of the register leaves
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] leaf_arrival.tcl]
load_design 4_cts.odb 4_cts.sdc
set_propagated_clock [get_clocks clk]

# Without parasitics the clock wires count as zero, which leaves out about half
# of the insertion delay of a large unit
estimate_parasitics -placement

proc fail {message} {
  puts stderr "error: $message"
  exit 1
}

set leaves [register_leaves]
if {[llength $leaves] == 0} {
  fail "no flip-flop clock pin on clk"
}

# -----------------------------------------------------------------------------
# Arrival per corner
# -----------------------------------------------------------------------------
# The least and the median are taken from the early arrival of each leaf and
# the greatest from its late arrival. The least at BC is the port clock latency of the SDC,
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

foreach corner $::env(CORNERS) {
  set early {}
  set late {}
  foreach pin $leaves {
    set arrival [leaf_arrival $pin $corner]
    if {[llength $arrival] != 2} {
      fail "no rising clock arrival at [get_full_name $pin] for $corner"
    }
    lappend early [lindex $arrival 0]
    lappend late [lindex $arrival 1]
  }

  puts [format "clock_insertion %s %s leaves %d least %.1f median %.1f greatest %.1f" \
    $design $corner [llength $leaves] [tcl::mathfunc::min {*}$early] [median $early] \
    [tcl::mathfunc::max {*}$late]]
}
