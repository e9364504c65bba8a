# =============================================================================
# port_budget.tcl : port groups and reference pin of a unit
# =============================================================================

# -----------------------------------------------------------------------------
# Reference pin alignment (ps)
# -----------------------------------------------------------------------------
# A top-level tree is assumed to bring the clock to the reference pins of all
# units within bc_alignment of each other at BC. At WC the trees of the units
# deepen by different amounts, so the pins may drift apart by up to wc_drift.
# The flow reads one SDC for both corners, which carries the BC figure. The
# layout check asks every port path that the drift reaches for the rest as
# extra slack at WC.
#
# The flow sources this file inside procedures, so its settings are global.
set ::bc_alignment 10
set ::wc_drift     70

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
# A port named like a port of the block keeps the block budget, and every
# other port carries a net between two units.
set ::block_port_names {rst_n irq s_axis_* m_axis_* s_axil_* m_axi_*}

proc is_block_port {port} {
  set name [get_full_name $port]
  foreach pattern $::block_port_names {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# Dictionary of block_inputs, unit_inputs, block_outputs and unit_outputs
proc port_groups {} {
  set groups [dict create block_inputs {} unit_inputs {} block_outputs {} unit_outputs {}]
  foreach port [all_inputs -no_clocks] {
    dict lappend groups [expr {[is_block_port $port] ? "block_inputs" : "unit_inputs"}] $port
  }
  foreach port [all_outputs] {
    dict lappend groups [expr {[is_block_port $port] ? "block_outputs" : "unit_outputs"}] $port
  }
  return $groups
}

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
