# Cell, area and timing report of one flow stage

source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr { [info exists ::env(HB_STAGE)] ? $::env(HB_STAGE) : "synth" }]
if { $stage eq "synth" } {
  load_design 1_synth.odb 1_synth.sdc
} elseif { $stage eq "place" } {
  load_design 3_place.odb 3_place.sdc
} elseif { $stage eq "cts" } {
  load_design 4_cts.odb 4_cts.sdc
} elseif { $stage eq "grt" } {
  load_design 5_1_grt.odb 5_1_grt.sdc
} elseif { $stage eq "route" } {
  load_design 6_final.odb 6_final.sdc
} else {
  error "HB_STAGE must be synth, place, cts, grt or route, not $stage"
}
set_dont_use $::env(DONT_USE_CELLS)

set report_name $::env(REPORTS_DIR)/hb_timing_$stage.rpt
set metrics_name $::env(REPORTS_DIR)/hb_metrics_$stage.txt
set data_group clk
set path_limit 10
set endpoint_limit 1000000
set fanout_limit 10
set fanout_floor 64

# Cells of a stand-in module (the engine stub of the shared variant) are
# counted apart, so the block figure holds only real logic.
set exclude_pattern [expr { [info exists ::env(HB_EXCLUDE_PATTERN)] ? $::env(HB_EXCLUDE_PATTERN) : "" }]

proc path_line { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  return [format "%9.3f  %s -> %s" [get_property $path_end slack] $start $end]
}

proc metric { view key value } {
  upvar #0 metrics_name metrics_name
  set out [open $metrics_name a]
  puts $out "$view $key $value"
  close $out
}

proc check_name { delay group } {
  if { $group eq "asynchronous" } {
    return [expr { $delay eq "max" ? "reset recovery" : "reset removal" }]
  }
  return [expr { $delay eq "max" ? "setup" : "hold" }]
}

# Endpoint slacks are summed here because report_tns has no corner option.
# A group that the design does not have is written as "none", which the
# summary counts as a failure.
proc corner_summary { out view corner delay group } {
  upvar #0 path_limit path_limit endpoint_limit endpoint_limit
  puts $out "corner $corner, $delay delay, group $group ([check_name $delay $group])"
  if { ![sta::is_path_group_name $group] } {
    puts $out "  no constrained path"
    puts $out ""
    metric $view "slack_${corner}_${delay}_${group}" none
    return
  }

  set failing [find_timing_paths -scenes $corner -path_delay $delay -path_group $group \
    -group_path_count $endpoint_limit -endpoint_path_count 1 -slack_max 0.0]
  set tns 0.0
  foreach path_end $failing {
    set tns [expr { $tns + [get_property $path_end slack] }]
  }
  set worst [find_timing_paths -scenes $corner -path_delay $delay -path_group $group \
    -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]

  if { [llength $worst] == 0 } {
    puts $out "  no constrained path"
    puts $out ""
    metric $view "slack_${corner}_${delay}_${group}" none
    return
  }
  set worst_slack [get_property [lindex $worst 0] slack]
  puts $out [format "  worst slack %.3f ns" $worst_slack]
  puts $out [format "  total negative slack %.3f ns over %d endpoints" $tns [llength $failing]]
  puts $out "  worst endpoints (slack ns, startpoint -> endpoint)"
  foreach path_end $worst {
    puts $out "  [path_line $path_end]"
  }
  puts $out ""
  metric $view "slack_${corner}_${delay}_${group}" [format "%.3f" $worst_slack]
  metric $view "failing_${corner}_${delay}_${group}" [llength $failing]
}

proc cell_table { out view } {
  upvar #0 exclude_pattern exclude_pattern
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set kinds {standard buffer macro excluded}
  set counts [dict create]
  set areas [dict create]
  foreach kind $kinds {
    dict set counts $kind 0
    dict set areas $kind 0.0
  }
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [lsearch -exact {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL ENDCAP} [$master getType]] >= 0 } {
      continue
    }
    set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
    if { $exclude_pattern ne "" && [string match $exclude_pattern [$inst getName]] } {
      set kind excluded
    } elseif { [$master isBlock] } {
      set kind macro
    } elseif { [string match sg13g2_buf_* [$master getName]] } {
      set kind buffer
    } else {
      set kind standard
    }
    dict incr counts $kind
    dict set areas $kind [expr { [dict get $areas $kind] + $area }]
  }

  set total_count 0
  set total_area 0.0
  puts $out [format "  %-24s %9s %14s" "cells" "count" "area um2"]
  foreach kind {standard buffer macro} label {"logic and flops" "buffers" "SRAM macros"} {
    puts $out [format "  %-24s %9d %14.1f" $label [dict get $counts $kind] [dict get $areas $kind]]
    incr total_count [dict get $counts $kind]
    set total_area [expr { $total_area + [dict get $areas $kind] }]
  }
  puts $out [format "  %-24s %9d %14.1f" "total" $total_count $total_area]
  if { $exclude_pattern ne "" } {
    puts $out [format "  %-24s %9d %14.1f" "stand-in cells, left out" \
      [dict get $counts excluded] [dict get $areas excluded]]
    metric $view excluded_cells [dict get $counts excluded]
    metric $view excluded_area [format "%.1f" [dict get $areas excluded]]
  }
  puts $out ""
  foreach kind {standard buffer macro} {
    metric $view ${kind}_cells [dict get $counts $kind]
    metric $view ${kind}_area [format "%.1f" [dict get $areas $kind]]
  }
}

proc net_driver { net } {
  foreach iterm [$net getITerms] {
    if { [$iterm isOutputSignal] } {
      return "[[$iterm getInst] getName] ([[[$iterm getInst] getMaster] getName])"
    }
  }
  return "port"
}

proc fanout_table { out } {
  upvar #0 fanout_limit fanout_limit fanout_floor fanout_floor
  set block [ord::get_db_block]
  set clock_net [[[$block findBTerm clk] getNet] getName]
  set wide_nets {}
  foreach net [$block getNets] {
    if { [$net isSpecial] } {
      continue
    }
    set loads [expr { [$net getITermCount] - 1 }]
    if { $loads >= $fanout_floor && [$net getName] ne $clock_net } {
      lappend wide_nets [list $loads $net]
    }
  }
  puts $out "  nets with the largest fanout, clock excluded (loads, net, driver)"
  foreach entry [lrange [lsort -integer -decreasing -index 0 $wide_nets] 0 [expr { $fanout_limit - 1 }]] {
    lassign $entry loads net
    puts $out [format "  %9d  %s  %s" $loads [$net getName] [net_driver $net]]
  }
  puts $out ""
}

proc timing_view { view title } {
  upvar #0 report_name report_name data_group data_group
  set out [open $report_name a]
  puts $out "== $title"
  puts $out ""
  cell_table $out $view
  set groups [list $data_group]
  if { [sta::recovery_removal_checks_enabled] } {
    lappend groups asynchronous
  }
  foreach group $groups {
    foreach {corner delay} {slow max fast min fast max slow min} {
      corner_summary $out $view $corner $delay $group
    }
  }
  close $out

  report_checks -scenes slow -path_delay max -path_group $data_group \
    -fields {slew cap fanout} -digits 3 >> $report_name
  report_checks -scenes fast -path_delay min -path_group $data_group \
    -fields {slew cap fanout} -digits 3 >> $report_name
}

# Power at one corner with the default activity (0.1 at inputs)
proc corner_power { view corner } {
  upvar #0 report_name report_name
  array set keys [list -corner $corner]
  lassign [sta::design_power [sta::parse_scene keys]] internal switching leakage total
  set out [open $report_name a]
  puts $out [format "power at corner %s: %.3f mW (internal %.3f, switching %.3f, leakage %.4f)" \
    $corner [expr { $total * 1e3 }] [expr { $internal * 1e3 }] [expr { $switching * 1e3 }] \
    [expr { $leakage * 1e3 }]]
  close $out
  metric $view "power_${corner}_mw" [format "%.4f" [expr { $total * 1e3 }]]
}

# Core area, utilization, unrouted nets, antenna violations and the supply
# connection of every instance
proc layout_checks { view } {
  upvar #0 report_name report_name
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set core [$block getCoreArea]
  set die [$block getDieArea]
  set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
  set die_area [expr { double([$die dx]) * [$die dy] / $dbu / $dbu }]
  set cell_area 0.0
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
    if { [$master isBlock] } {
      set macro_area [expr { $macro_area + $area }]
    } elseif { [$master getType] ne "CORE_SPACER" } {
      set cell_area [expr { $cell_area + $area }]
    }
  }
  set utilization [expr { 100.0 * $cell_area / ($core_area - $macro_area) }]

  # A signal net with more than one pin must carry routed wire.
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL" } {
      incr unrouted
    }
  }

  set antenna_nets [check_antennas]

  set out [open $report_name a]
  puts $out [format "die %.1f um2, core %.1f um2, macros %.1f um2" $die_area $core_area $macro_area]
  puts $out [format "utilization %.1f%% (cells other than fill over the core less the macros)" \
    $utilization]
  puts $out "unrouted nets $unrouted, nets with antenna violations $antenna_nets"
  close $out
  metric $view die_area [format "%.1f" $die_area]
  metric $view core_area [format "%.1f" $core_area]
  metric $view utilization [format "%.2f" $utilization]
  metric $view unrouted_nets $unrouted
  metric $view antenna_nets $antenna_nets

  foreach net_name {VDD VSS} {
    set error_file $::env(REPORTS_DIR)/hb_grid_$net_name.rpt
    file delete $error_file
    # check_power_grid raises an error when any node is left open
    set floating [catch { check_power_grid -net $net_name -error_file $error_file }]
    set out [open $report_name a]
    puts $out "power grid $net_name: [expr { $floating ? "open nodes, see $error_file" : "connected" }]"
    close $out
    metric $view "grid_${net_name}_open" $floating
  }
}

set out [open $report_name w]
close $out
set out [open $metrics_name w]
close $out

# Before placement the reset nets are not buffered, so recovery and removal
# checks would only report the missing tree. We switch those checks off there
# and time data pins only. The placed view has buffered resets and times them.
set out [open $report_name a]
puts $out "design $::env(DESIGN_NAME), clock clk period [get_property [get_clocks clk] period] ns"
if { $stage eq "synth" } {
  sta::set_recovery_removal_checks_enabled 0
  puts $out "ideal clock, data pins only (reset recovery and removal are not timed)"
} elseif { $stage in {cts grt route} } {
  puts $out "propagated clock, data pins and reset recovery and removal"
} else {
  puts $out "ideal clock, data pins and reset recovery and removal"
}
puts $out ""
close $out

if { $stage eq "synth" } {
  # The mapper's own buffering is counted but not timed, because its buffers
  # are removed below.
  set out [open $report_name a]
  puts $out "== netlist as synthesized"
  puts $out ""
  cell_table $out synth
  close $out

  # The synthesized netlist leaves register outputs with thousands of loads
  # unbuffered, which swamps every other path. We strip the mapper's buffers
  # and let the resizer build fanout trees without placement, so this view
  # shows the logic depth the RTL owns.
  remove_buffers
  set out [open $report_name a]
  puts $out "== netlist without the mapper's buffers"
  puts $out ""
  fanout_table $out
  close $out
  repair_design -pre_placement
  timing_view buffered "after repair_design without placement, no wire parasitics"
} elseif { $stage eq "place" } {
  estimate_parasitics -placement
  timing_view placed "after placement with the flow's buffering, placement parasitics"
} elseif { $stage eq "cts" } {
  set_propagated_clock [all_clocks]
  estimate_parasitics -placement
  timing_view cts "after clock tree synthesis and hold repair, propagated clock, placement parasitics"
  foreach corner {slow fast} {
    corner_power cts $corner
  }
} elseif { $stage eq "grt" } {
  set_propagated_clock [all_clocks]
  estimate_parasitics -global_routing
  timing_view grt "after global routing and its repair, propagated clock, global route parasitics"
  foreach corner {slow fast} {
    corner_power grt $corner
  }
} else {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  timing_view routed "after routing, propagated clock, extracted parasitics"
  layout_checks routed
  foreach corner {slow fast} {
    corner_power routed $corner
  }
}

metric all complete 1
puts [exec cat $report_name]
