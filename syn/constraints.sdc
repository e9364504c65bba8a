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
# Ports
# -----------------------------------------------------------------------------
# The same budget holds at the block ports and at the ports of a unit laid
# out alone, where a neighbouring unit stands in for the outside. The minimum
# input delay is the 50 ps hold margin of the source plus 100 ps, the least
# clock insertion delay of a source flop on the same clock tree. Where the
# capturing flops sit deeper in the tree than that, layout adds hold buffers.
set data_inputs [all_inputs -no_clocks]

set_driving_cell -lib_cell $driving_cell $data_inputs
set_load $port_load [all_outputs]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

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
