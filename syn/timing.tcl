# =============================================================================
# timing.tcl : slow-corner setup timing of the netlist per unit
# =============================================================================
# Reads SYNTH_LIBS, SYNTH_NETLIST, SYNTH_SDC and SYNTH_OUT from the environment,
# and SYNTH_TOP (sre_top unless set) and SYNTH_MACROS (the expected tile count)
# where they are set.

# -----------------------------------------------------------------------------
# Report groups
# -----------------------------------------------------------------------------
# A path belongs to a group by its endpoint pin name (to), or by passing
# through the ports of a kept submodule (through).
set groups {
  u_ingress      to      {^u_ingress[/.]}
  u_hash         to      {^u_hash[/.]}
  u_heavy        to      {^u_heavy[/.]}
  u_heavy.fetch  through u_heavy/u_fetch
  u_heavy.decide through u_heavy/u_decide
  u_heavy.store  to      {^u_heavy[/.]u_store[/.]}
  u_light        to      {^u_light[/.]}
  u_query        to      {^u_query[/.]}
  u_epoch        to      {^u_epoch[/.]}
  u_export       to      {^u_export[/.]}
  u_csr          to      {^u_csr[/.]}
  heavy_tile_mux to      {^u_heavy/.*u_ram[^/]*/rd_data}
  light_tile_mux to      {^u_light/.*u_ram[^/]*/rd_data}
}

set tcpm_groups {
  u_ingress      to      {^u_ingress[/.]}
  u_hash         to      {^u_hash[/.]}
  u_conn         to      {^u_conn[/.]}
  u_track        to      {^u_track[/.]}
  u_event        to      {^u_event[/.]}
  u_csr          to      {^u_csr[/.]}
  conn_tile_mux  to      {^u_conn/.*u_table[^/]*/rd_data}
  track_tile_mux to      {^u_track/.*u_ram[^/]*/rd_data}
}

set worst_endpoints 20000
set worst_buses     20

proc fail {message} {
  puts stderr "error: $message"
  exit 1
}

proc ns {value} {
  return [format "%.3f" $value]
}

# -----------------------------------------------------------------------------
# Top
# -----------------------------------------------------------------------------
set top sre_top
set title "Sunrise-ES synthesis timing summary"
if {[info exists ::env(SYNTH_TOP)] && $::env(SYNTH_TOP) ne ""} {
  set top $::env(SYNTH_TOP)
}
if {$top eq "sre_tcpm_top"} {
  set groups $tcpm_groups
  set title "Sunrise-ES TCP monitor synthesis timing summary"
} elseif {$top ne "sre_top"} {
  fail "no report groups for $top"
}

set macros_expected ""
if {[info exists ::env(SYNTH_MACROS)]} {
  set macros_expected $::env(SYNTH_MACROS)
  if {![string is integer -strict $macros_expected]} {
    fail "SYNTH_MACROS ($macros_expected) is not a tile count"
  }
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
foreach name {SYNTH_LIBS SYNTH_NETLIST SYNTH_SDC SYNTH_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    fail "$name is not set"
  }
}

foreach lib $::env(SYNTH_LIBS) {
  if {![file exists $lib]} {
    fail "library $lib not found"
  }
  read_liberty $lib
}
if {![file exists $::env(SYNTH_NETLIST)]} {
  fail "netlist $::env(SYNTH_NETLIST) not found"
}
read_verilog $::env(SYNTH_NETLIST)
link_design $top
read_sdc $::env(SYNTH_SDC)

# The libraries and the SDC are in ps, and every report below is in ns
set_cmd_units -time ns

set summary_file "$::env(SYNTH_OUT)/timing_summary.txt"
set paths_file "$::env(SYNTH_OUT)/timing_paths.txt"
file delete -force $summary_file $paths_file
set summary [open $summary_file w]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set std_count 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
set flop_count 0

foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set ref [get_property $inst ref_name]
  if {![info exists cell_area($ref)]} {
    set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
    if {$lib_cell eq ""} {
      fail "cell $ref of [get_full_name $inst] has no library view"
    }
    set cell_area($ref) [get_property $lib_cell area]
  }
  if {[string match fakeregfile_* $ref]} {
    incr macro_count
    set macro_area [expr {$macro_area + $cell_area($ref)}]
  } else {
    incr std_count
    set std_area [expr {$std_area + $cell_area($ref)}]
    set unit [lindex [split [get_full_name $inst] /.] 0]
    if {![string match u_* $unit]} {
      set unit top
    }
    if {![info exists unit_count($unit)]} {
      set unit_count($unit) 0
      set unit_area($unit) 0.0
    }
    incr unit_count($unit)
    set unit_area($unit) [expr {$unit_area($unit) + $cell_area($ref)}]
    if {[string match DFF* $ref]} {
      incr flop_count
    }
  }
}
if {$std_count == 0 || $macro_count == 0} {
  fail "netlist holds $std_count standard cells and $macro_count macros"
}

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
# Logic depth counts the cells after the launching flop, macro or port
proc path_depth {path_end} {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    if {[get_property [get_property $point pin] direction] eq "output"} {
      incr depth
    }
  }
  return $depth
}

proc path_row {label path_end} {
  set points [get_property $path_end points]
  set arrival [get_property [lindex $points end] arrival]
  return [format "%-15s %8s %8s %6d  %s -> %s" $label \
    [ns [get_property $path_end slack]] [ns $arrival] [path_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# -----------------------------------------------------------------------------
# Endpoints per group
# -----------------------------------------------------------------------------
set endpoint_names {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  lappend endpoint_names $name
  set endpoint_pin($name) $pin
}

foreach {group kind pattern} $groups {
  set group_pins($group) {}
  if {$kind eq "to"} {
    foreach name [lsearch -all -inline -regexp $endpoint_names $pattern] {
      lappend group_pins($group) $endpoint_pin($name)
    }
  } else {
    set group_pins($group) [get_pins -quiet $pattern/*]
  }
  set group_kind($group) $kind
  if {[llength $group_pins($group)] == 0} {
    fail "no pin matches group $group ($pattern)"
  }
}
set group_pins(outputs) [all_outputs]
set group_kind(outputs) to

# -----------------------------------------------------------------------------
# Worst registers
# -----------------------------------------------------------------------------
# OpenSTA frees the paths of one search at the next, so each result is turned
# into text before the next search. Flop endpoints are grouped by register
# with the bit index dropped.
set period [get_property [get_clocks clk] period]
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set failing_count [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]

set flop_pins {}
foreach name [lsearch -all -inline -regexp -not $endpoint_names {u_tile/}] {
  lappend flop_pins $endpoint_pin($name)
}

set buses {}
foreach path_end [find_timing_paths -path_delay max -to $flop_pins \
  -group_path_count $worst_endpoints -endpoint_path_count 1] {
  set name [get_full_name [get_property $path_end endpoint]]
  regsub -all {\[[0-9]+\]} $name {[*]} bus
  if {![info exists bus_count($bus)]} {
    lappend buses $bus
    set bus_count($bus) 0
    set bus_slack($bus) [ns [get_property $path_end slack]]
    set bus_start($bus) [get_full_name [get_property $path_end startpoint]]
    set bus_depth($bus) [path_depth $path_end]
  }
  incr bus_count($bus)
}

# -----------------------------------------------------------------------------
# Worst path per group
# -----------------------------------------------------------------------------
set report [open $paths_file w]
close $report
set group_names {}
foreach {group kind pattern} $groups {
  lappend group_names $group
}
foreach group [concat $group_names outputs] {
  set path_end [find_timing_paths -path_delay max -$group_kind($group) $group_pins($group) \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $path_end] != 1} {
    fail "no setup path ends in group $group"
  }
  set group_row($group) [path_row $group $path_end]
  set group_failing($group) [llength [find_timing_paths -path_delay max \
    -$group_kind($group) $group_pins($group) -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1]]

  sta::redirect_file_append_begin $paths_file
  puts "=== $group"
  report_checks -path_delay max -$group_kind($group) $group_pins($group) \
    -fields {fanout slew cap} -digits 3
  sta::redirect_file_end
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
puts $summary $title
puts $summary ""
puts $summary "Corner             ASAP7 RVT SS (WC), fakeregfile_128x64 single corner"
puts $summary "Clock              clk [ns $period] ns, ideal, no wire load"
puts $summary "Standard cells     $std_count ([format %.1f $std_area] um2, $flop_count flops)"
if {$macros_expected eq ""} {
  puts $summary "Macros             $macro_count ([format %.1f $macro_area] um2)"
} else {
  puts $summary "Macros             $macro_count ([format %.1f $macro_area] um2, $macros_expected expected)"
}
puts $summary "Cells              [expr {$std_count + $macro_count}] ([format %.1f [expr {$std_area + $macro_area}]] um2)"
puts $summary "WNS                [ns $wns] ns"
puts $summary "TNS                [ns $tns] ns"
puts $summary "Failing endpoints  $failing_count"
puts $summary ""
puts $summary "Standard cells per unit (count, area in um2)"
puts $summary ""
foreach unit [lsort [array names unit_count]] {
  puts $summary [format "%-15s %8d %10.1f" $unit $unit_count($unit) $unit_area($unit)]
}
puts $summary ""
puts $summary "Worst setup path per group (slack and arrival in ns, depth in cells)"
puts $summary ""
puts $summary [format "%-15s %8s %8s %6s  %s" group slack arrival depth "startpoint -> endpoint"]
foreach group [concat $group_names outputs] {
  puts $summary "$group_row($group)  failing $group_failing($group)"
}
puts $summary ""
puts $summary "Worst registers among the $worst_endpoints worst flop endpoints (slack in ns, bits, depth)"
puts $summary ""
foreach bus [lrange $buses 0 [expr {$worst_buses - 1}]] {
  puts $summary [format "%8s %5d %4d  %s <- %s" $bus_slack($bus) $bus_count($bus) \
    $bus_depth($bus) $bus $bus_start($bus)]
}

close $summary
puts "timing summary written to $summary_file"

# The summary is kept for a wrong tile count, which still fails the run
if {$macros_expected ne "" && $macro_count != $macros_expected} {
  fail "netlist holds $macro_count macros, $macros_expected expected"
}
exit 0
