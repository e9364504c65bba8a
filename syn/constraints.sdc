# =============================================================================
# constraints.sdc : Sunrise-ES timing constraints, ASAP7 (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clock and block port budget
# -----------------------------------------------------------------------------
set clk_period      2604
set input_max       520
set input_min       150
set output_max      520
set output_min      50
set port_load       3.898
set driving_cell    BUFx2_ASAP7_75t_R

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Reference pin
# -----------------------------------------------------------------------------
# A unit laid out alone stands in for its neighbours at its ports. Its port
# delays are counted from the clock arrival at one of its own register leaves,
# the reference pin, which the timer takes at each corner from the unit's own
# tree. Any leaf serves, because the unit's own timing counts every other leaf
# from it. The alignment of the reference pins of different units is set out
# in port_budget.tcl.
#
# Before CTS the clock is ideal, so every leaf, the reference pin too, sits at
# zero latency.
#
# A whole block faces logic outside it, whose tree is not known here, so its
# ports are counted from the ideal clock, as in synthesis.
#
# The flow reads a copy of this file, so the port groups and the reference pin
# are found through SRE_SYN_DIR, which the flow configuration sets.
source [file join $::env(SRE_SYN_DIR) port_budget.tcl]

set whole_blocks {sre_top sre_tcpm_top}
set reference_pin {}
if {[current_design] ni $whole_blocks} {
  set reference_pin [reference_leaf]
  if {$reference_pin eq {}} {
    error "constraints.sdc: [current_design] has no register leaf on clk"
  }
}

# set_input_delay or set_output_delay on clk, counted from the reference pin
# where the design has one
proc port_delay {command minmax delay ports} {
  global reference_pin
  set reference {}
  if {$reference_pin ne {}} {
    set reference [list -reference_pin $reference_pin]
  }
  $command -clock clk {*}$reference -$minmax $delay $ports
}

set ports         [port_groups]
set block_inputs  [dict get $ports block_inputs]
set block_outputs [dict get $ports block_outputs]
set unit_inputs   [dict get $ports unit_inputs]
set unit_outputs  [dict get $ports unit_outputs]

# -----------------------------------------------------------------------------
# Block ports
# -----------------------------------------------------------------------------
# A port named like a port of the block keeps the budget above, whether it
# sits on the block or on a unit laid out alone.
set_driving_cell -lib_cell $driving_cell [all_inputs -no_clocks]
set_load $port_load [all_outputs]

if {[llength $block_inputs] > 0} {
  port_delay set_input_delay  max $input_max  $block_inputs
  port_delay set_input_delay  min $input_min  $block_inputs
}
if {[llength $block_outputs] > 0} {
  port_delay set_output_delay max $output_max $block_outputs
  port_delay set_output_delay min $output_min $block_outputs
}

# -----------------------------------------------------------------------------
# Unit ports
# -----------------------------------------------------------------------------
# A net between two units crosses the boundary at one time in the cycle, after
# the clock edge at the reference pins. The source must deliver by that time
# less the margin, and the sink assumes arrival at that time plus the margin,
# so the two layouts of a path leave twice the margin of every period
# unclaimed. It covers the alignment of the reference pins at both corners and
# the top-level wire between the units. Both layouts take the net's crossing
# time from the same port name, which sre_top keeps equal on both sides of
# every unit-to-unit net.
#
# For hold, the sink assumes its data changes no earlier than the hold promise
# after the edge at its reference pin. The source keeps its data that long
# plus the BC alignment after the edge at its own reference pin.
#
# A few nets pass through one unit in gates only. They cross into that unit
# early and out of it late, which leaves the unit a window of its own.
set crossing_time   [expr {$clk_period / 2}]
set crossing_margin 100
set hold_promise    40
set crossing_exceptions {
  exp_maint_*   600  "export into the epoch manager's maintenance mux"
  config_hold   600  "epoch manager into the CSR write decode"
  export_busy   600  "export into the CSR write decode"
  maint_*      1300  "maintenance mux to the heavy and light RAM ports"
  swap_cmd     1300  "CSR write decode to the epoch manager"
  ring_reset   1300  "CSR write decode to the export"
}

proc crossing_of {port default exceptions} {
  set name [get_full_name $port]
  foreach {pattern time reason} $exceptions {
    if {[string match $pattern $name]} {
      return $time
    }
  }
  return $default
}

foreach port $unit_inputs {
  set crossing [crossing_of $port $crossing_time $crossing_exceptions]
  port_delay set_input_delay  max [expr {$crossing + $crossing_margin}] $port
  port_delay set_input_delay  min $hold_promise $port
}
foreach port $unit_outputs {
  set crossing [crossing_of $port $crossing_time $crossing_exceptions]
  port_delay set_output_delay max [expr {$clk_period - $crossing + $crossing_margin}] $port
  port_delay set_output_delay min [expr {-($hold_promise + $::bc_alignment)}] $port
}

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# SRE_RESET_TIMED selects how rst_n is treated and is set by the flow
# configuration. In synthesis (0 or unset) the synchronous reset still fans
# out unbuffered to every control flop, so its net delay means nothing and its
# paths are cut. In layout (1) the reset tree is buffered at placement and
# rst_n is timed like any other input.
#
# Every ready and valid output (the stream readies, the AXI4-Lite readies and
# valids, m_axis_rsp_tvalid and the AXI4 master's valids and bready) and
# m_axi_wlast pass rst_n through one gate. The block port delays above budget
# the path. rst_n arrives 520 ps after the launching edge and the port must
# settle 520 ps before the capturing edge, which leaves 1564 ps of the 2604 ps
# period for the gate and the reset buffering ahead of it.
set reset_port [get_ports -quiet rst_n]
set reset_timed [expr {[info exists ::env(SRE_RESET_TIMED)] && $::env(SRE_RESET_TIMED) eq "1"}]

if {[llength $reset_port] > 0 && !$reset_timed} {
  set_false_path -from $reset_port
}
