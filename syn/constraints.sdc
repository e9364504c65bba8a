# =============================================================================
# constraints.sdc : Sunrise-ES timing constraints, ASAP7 (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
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
# A unit laid out alone stands in for its neighbours at its ports, and a
# neighbouring source or sink sits as deep in the same balanced tree as the
# unit's own register leaves. The port delays are therefore referenced to a
# virtual clock whose latency is the clock insertion delay measured at those
# leaves. It applies to inputs and outputs alike, so the outputs take the hold
# requirement that the inputs lose.
#
# The flow reads this file once for WC and BC, and set_clock_latency takes an
# early and a late value but no corner. Each figure is therefore the least
# leaf insertion delay at BC, rounded down, for both corners. A WC figure would
# launch the inputs at BC later than any real source could and hide real hold
# violations there, while the BC figure only adds pessimism at WC.
#
# Before CTS the real clock is ideal at zero latency, so until then input paths
# look tighter and output paths looser by the latency.
#
# The latency is given as source latency, because clock tree synthesis marks
# every clock propagated, the virtual one too, and a propagated clock drops
# its ideal network latency but keeps its source latency.
#
# Latency of each unit in ps, with the run it was measured from
set unit_latencies {
  sre_ingress   70  "clock tree run at the layout sizes, CTS repair skipped"
  sre_query     72  "clock tree run at the layout sizes, CTS repair skipped"
  sre_epoch     73  "clock tree run at the layout sizes, CTS repair skipped"
  sre_light    138  "clock tree run at the layout sizes, CTS repair skipped"
  sre_heavy    219  "clock tree run at the layout sizes, CTS repair skipped"
  sre_export   265  "clock tree run at the layout sizes, CTS repair skipped"
  sre_hash     231  "clock tree run at the layout sizes, CTS repair skipped"
  sre_csr       82  "clock tree run at the layout sizes, CTS repair skipped"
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
foreach {unit latency run} $unit_latencies {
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
# Ports
# -----------------------------------------------------------------------------
# The same budget holds at the block ports and at the ports of a unit laid
# out alone, counted from the edge of the port clock.
set data_inputs [all_inputs -no_clocks]

set_driving_cell -lib_cell $driving_cell $data_inputs
set_load $port_load [all_outputs]

set_input_delay  -clock clk_port -max $input_max  $data_inputs
set_input_delay  -clock clk_port -min $input_min  $data_inputs
set_output_delay -clock clk_port -max $output_max [all_outputs]
set_output_delay -clock clk_port -min $output_min [all_outputs]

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
