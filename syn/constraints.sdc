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
# Port clock
# -----------------------------------------------------------------------------
# A unit laid out alone stands in for its neighbours at its ports. The block
# is assumed to get one balanced tree, in which the earliest register leaves
# of every unit sit at the same insertion delay. The port delays are therefore
# referenced to a virtual clock whose latency is that delay as measured in the
# unit's own tree, so a neighbour's flop launches no earlier than the unit's
# earliest flop.
#
# The flow reads this file once for WC and BC, and set_clock_latency takes an
# early and a late value but no corner. Each figure is therefore taken from the
# leaves at BC and serves both corners.
#
# Before CTS the real clock is ideal at zero latency, so until then input paths
# look tighter and output paths looser by the latency.
#
# The latency is given as source latency, because clock tree synthesis marks
# every clock propagated, the virtual one too, and a propagated clock drops
# its ideal network latency but keeps its source latency.
#
# Latency of each unit in ps, with its source. Extraction after routing puts
# the leaves 13 to 32% earlier than the placement estimate of a clock tree run,
# so a figure is taken from a final layout where one exists, 5 ps below its
# least BC leaf, and is estimated from a clock tree run otherwise. The layout
# check fails unless the least BC leaf of the final layout lies between the
# figure and the figure plus latency_window.
set latency_window 10
set unit_latencies {
  sre_ingress   60  "clock tree run at the layout sizes, 70 ps, less 10 ps"
  sre_query     62  "clock tree run at the layout sizes, 72 ps, less 10 ps"
  sre_epoch     58  "final layout, 62.8 ps"
  sre_light    102  "final layout, 107.5 ps"
  sre_heavy    144  "final layout, 149.8 ps"
  sre_export   202  "estimate, clock tree run at the layout sizes, 265 ps, less 22% and 5 ps"
  sre_hash     175  "estimate, clock tree run at the layout sizes, 231 ps, less 22% and 5 ps"
  sre_csr       60  "final layout, 65.0 ps"
}

# A whole block faces logic outside it, whose tree is not known here, so its
# ports keep the ideal timing of synthesis. A clock tree run that measures a
# figure has none yet, and its tree does not depend on the port delays.
set whole_blocks {sre_top sre_tcpm_top}
set design [current_design]
set insertion_run [expr {[info exists ::env(SRE_INSERTION_RUN)] && $::env(SRE_INSERTION_RUN) eq "1"}]

set port_latency ""
if {$design in $whole_blocks || $insertion_run} {
  set port_latency 0
}
foreach {unit latency source} $unit_latencies {
  if {$port_latency eq "" && $unit eq $design} {
    set port_latency $latency
  }
}
if {$port_latency eq ""} {
  error "constraints.sdc: no port clock latency for $design, measure it with make pnr-insertion UNIT=$design"
}

create_clock -name clk_port -period $clk_period
set_clock_latency -source $port_latency [get_clocks clk_port]

# -----------------------------------------------------------------------------
# Block ports
# -----------------------------------------------------------------------------
# A port whose name is one of the block's own keeps the budget above, whether
# it sits on the block or on a unit laid out alone. It is counted from the
# clock edge at the block's earliest register leaves, which is the port clock
# of a unit and the ideal clock of a whole block.
set block_port_names {rst_n irq s_axis_* m_axis_* s_axil_* m_axi_*}

proc is_block_port {port names} {
  set name [get_full_name $port]
  foreach pattern $names {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set block_inputs  {}
set block_outputs {}
set unit_inputs   {}
set unit_outputs  {}
foreach port [all_inputs -no_clocks] {
  if {[is_block_port $port $block_port_names]} {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  if {[is_block_port $port $block_port_names]} {
    lappend block_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

set_driving_cell -lib_cell $driving_cell [all_inputs -no_clocks]
set_load $port_load [all_outputs]

if {[llength $block_inputs] > 0} {
  set_input_delay  -clock clk_port -max $input_max  $block_inputs
  set_input_delay  -clock clk_port -min $input_min  $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk_port -max $output_max $block_outputs
  set_output_delay -clock clk_port -min $output_min $block_outputs
}

# -----------------------------------------------------------------------------
# Unit ports
# -----------------------------------------------------------------------------
# A net between two units crosses the boundary at one time in the cycle, after
# the port clock edge. The source must deliver by that time less the margin,
# and the sink assumes arrival at that time plus the margin, so the two layouts
# of a path leave twice the margin of every period unclaimed. It covers the
# top-level wire between the units and the leaves of the units, which the tree
# aligns at one corner only. Both layouts take the net's crossing time from the
# same port name, which sre_top keeps equal on both sides of every
# unit-to-unit net.
#
# For hold, the sink assumes its data changes no earlier than the hold promise
# after the edge. The source keeps its data that long plus the latency window,
# because its own figure may lie that far below its earliest leaf. A flop's
# clock-to-output delay at BC gives most of it.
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
  set_input_delay  -clock clk_port -max [expr {$crossing + $crossing_margin}] $port
  set_input_delay  -clock clk_port -min $hold_promise $port
}
foreach port $unit_outputs {
  set crossing [crossing_of $port $crossing_time $crossing_exceptions]
  set_output_delay -clock clk_port -max [expr {$clk_period - $crossing + $crossing_margin}] $port
  set_output_delay -clock clk_port -min [expr {-($hold_promise + $latency_window)}] $port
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
# valids, m_axis_rsp_tvalid and the AXI4 master's valids and bready) passes
# rst_n through one gate. The path is budgeted by the port delays above: 520 ps
# before the clock edge at rst_n and 520 ps after the gate at the port leave
# 1564 ps of the 2604 ps period for the gate and the reset buffering ahead of
# it.
set reset_port [get_ports -quiet rst_n]
set reset_timed [expr {[info exists ::env(SRE_RESET_TIMED)] && $::env(SRE_RESET_TIMED) eq "1"}]

if {[llength $reset_port] > 0 && !$reset_timed} {
  set_false_path -from $reset_port
}
