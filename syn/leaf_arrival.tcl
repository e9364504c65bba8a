# =============================================================================
# leaf_arrival.tcl : clock arrival at the register leaves
# =============================================================================

# -----------------------------------------------------------------------------
# Register leaves
# -----------------------------------------------------------------------------
# The RAM tiles hang on the same tree but are left out, because a port of the
# unit never faces a tile.
proc register_leaves {} {
  set leaves {}
  foreach pin [all_registers -clock clk -edge_triggered -clock_pins] {
    set inst [get_cells -of_objects $pin]
    if {[get_property $inst is_memory] || [get_property $inst is_macro]} {
      continue
    }
    lappend leaves $pin
  }
  return $leaves
}

# The reference pin of the port delays is the first register leaf by name, or
# an empty list when the design has no register leaf
proc reference_leaf {} {
  set named {}
  foreach pin [register_leaves] {
    lappend named [list [get_full_name $pin] $pin]
  }
  return [lindex [lsort -dictionary -index 0 $named] 0 1]
}

# -----------------------------------------------------------------------------
# Arrival of one leaf
# -----------------------------------------------------------------------------
# report_arrival is the only command that gives the arrival of one pin at one
# corner, so its line for the rising clock edge is read back. The result is
# the early and the late arrival, or an empty list when the line is missing.
proc leaf_arrival {pin corner} {
  set number {-?[0-9]+(?:\.[0-9]+)?}
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 2 $pin
  set text [sta::redirect_string_end]
  if {![regexp -line "^\\(clk \\^\\) r ($number):($number) " $text -> early late]} {
    return {}
  }
  return [list $early $late]
}
