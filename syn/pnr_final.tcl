# =============================================================================
# pnr_final.tcl : corner slacks and routed nets after the final report
# =============================================================================

source [file join [file dirname [file normalize [info script]]] port_budget.tcl]

set report_file $::env(REPORTS_DIR)/6_pnr_check.rpt
set report [open $report_file w]

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
# Slacks are in ps, and a positive TNS never occurs
foreach corner $::env(CORNERS) {
  set setup_ws  [sta::worst_slack -corner $corner -max]
  set setup_tns [sta::total_negative_slack -corner $corner -max]
  set hold_ws   [sta::worst_slack -corner $corner -min]
  set hold_tns  [sta::total_negative_slack -corner $corner -min]
  puts $report [format "corner %-3s setup_ws %10.2f setup_tns %12.2f hold_ws %10.2f hold_tns %12.2f" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}

# -----------------------------------------------------------------------------
# Reset to gated ready and valid ports
# -----------------------------------------------------------------------------
set reset_port [get_ports -quiet rst_n]
set ready_ports [get_ports -quiet {s_axis_rec_tready s_axis_qry_tready s_axil_awready
  s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid m_axis_rsp_tvalid m_axi_awvalid
  m_axi_wvalid m_axi_wlast m_axi_bready}]
if {[llength $reset_port] > 0 && [llength $ready_ports] > 0} {
  foreach corner $::env(CORNERS) {
    set path [lindex [find_timing_paths -from $reset_port -to $ready_ports \
      -path_delay max -scenes $corner -group_path_count 1] 0]
    if {$path eq ""} {
      puts $report "reset_to_ready $corner unconstrained"
    } else {
      set arrival [get_property [lindex [get_property $path points] end] arrival]
      puts $report [format "reset_to_ready %-3s arrival %8.2f slack %8.2f" $corner \
        $arrival [get_property $path slack]]
    }
  }
}

# -----------------------------------------------------------------------------
# Drift of the reference pins at WC
# -----------------------------------------------------------------------------
# The reference pins are assumed to lie within the BC alignment. At WC the paths
# that the drift reaches must keep the rest as slack: the hold of every unit
# output, whose sink assumes the other unit's edge, and both checks of every
# block port, whose budget is counted from the edge of the whole block. The
# crossing margins cover the setup of the unit-to-unit nets.
puts $report "drift required [expr {$::wc_drift - $::bc_alignment}]"
set groups [port_groups]
foreach {group direction checks} {unit_outputs -to {min} block_inputs -from {max min}
                                  block_outputs -to {max min}} {
  set ports [dict get $groups $group]
  foreach check $checks {
    set line "drift WC $group $check ports [llength $ports]"
    if {[llength $ports] > 0} {
      set path [lindex [find_timing_paths $direction $ports -path_delay $check \
        -scenes WC -group_path_count 1] 0]
      if {$path eq ""} {
        append line " unconstrained"
      } else {
        append line [format " slack %.2f" [get_property $path slack]]
      }
    }
    puts $report $line
  }
}

# -----------------------------------------------------------------------------
# Reference pin and leaves per corner
# -----------------------------------------------------------------------------
# The port delays are counted from the reference pin, whose arrival a
# top-level tree has to align with the other units. The least and the
# greatest leaf show where it lies among the unit's leaves.
set reference [reference_leaf]
set leaves [register_leaves]
foreach corner $::env(CORNERS) {
  set arrival {}
  if {$reference ne {}} {
    set arrival [leaf_arrival $reference $corner]
  }
  if {[llength $arrival] != 2} {
    puts $report "reference $corner unread"
  } else {
    puts $report [format "reference %-3s early %.2f late %.2f pin %s" $corner \
      {*}$arrival [get_full_name $reference]]
  }
  set least ""
  set greatest ""
  set count 0
  foreach pin $leaves {
    set arrival [leaf_arrival $pin $corner]
    if {[llength $arrival] != 2} {
      puts $report "leaves $corner unread [get_full_name $pin]"
      set least ""
      break
    }
    incr count
    lassign $arrival early late
    if {$least eq "" || $early < $least} {
      set least $early
    }
    if {$greatest eq "" || $late > $greatest} {
      set greatest $late
    }
  }
  if {$least ne ""} {
    puts $report [format "leaves %-3s count %d least %.2f greatest %.2f" $corner $count \
      $least $greatest]
  }
}

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins counts as routed once it has a wire
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $report "nets signal $signal_nets routed $routed_nets"

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------
set std_count 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr std_count
    set std_area [expr {$std_area + $area}]
  }
}
set core [[ord::get_db_block] getCoreArea]
set die [[ord::get_db_block] getDieArea]
puts $report [format "cells standard %d area %.2f macros %d area %.2f" \
  $std_count $std_area $macro_count $macro_area]
puts $report [format "die %.2f x %.2f core %.2f x %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}] \
  [expr {double([$core dx]) / $dbu}] [expr {double([$core dy]) / $dbu}]]

close $report
puts "layout check written to $report_file"
