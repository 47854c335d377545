# Post-synthesis cell and timing summary at the slow and fast corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set_dont_use $::env(DONT_USE_CELLS)

set report_name $::env(REPORTS_DIR)/hb_timing.rpt
set data_group clk
set path_limit 5
set endpoint_limit 1000000
set fanout_limit 10
set fanout_floor 64

proc path_line { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  return [format "%9.3f  %s -> %s" [get_property $path_end slack] $start $end]
}

# Endpoint slacks are summed here because report_tns has no corner option.
proc corner_summary { out corner delay group } {
  upvar #0 path_limit path_limit endpoint_limit endpoint_limit
  set failing [find_timing_paths -scenes $corner -path_delay $delay -path_group $group \
    -group_path_count $endpoint_limit -endpoint_path_count 1 -slack_max 0.0]
  set tns 0.0
  foreach path_end $failing {
    set tns [expr { $tns + [get_property $path_end slack] }]
  }
  set worst [find_timing_paths -scenes $corner -path_delay $delay -path_group $group \
    -group_path_count $path_limit -endpoint_path_count 1 -sort_by_slack]

  puts $out "corner $corner, $delay delay, group $group"
  if { [llength $worst] == 0 } {
    puts $out "  no constrained path"
    puts $out ""
    return
  }
  puts $out [format "  worst slack %.3f ns" [get_property [lindex $worst 0] slack]]
  puts $out [format "  total negative slack %.3f ns over %d endpoints" $tns [llength $failing]]
  puts $out "  worst endpoints (slack ns, startpoint -> endpoint)"
  foreach path_end $worst {
    puts $out "  [path_line $path_end]"
  }
  puts $out ""
}

proc cell_table { out } {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set counts [dict create standard 0 buffer 0 macro 0]
  set areas [dict create standard 0.0 buffer 0.0 macro 0.0]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
    if { [$master isBlock] } {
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
  puts $out ""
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

proc timing_view { title } {
  upvar #0 report_name report_name data_group data_group
  set out [open $report_name a]
  puts $out "== $title"
  puts $out ""
  cell_table $out
  corner_summary $out slow max $data_group
  corner_summary $out fast min $data_group
  corner_summary $out fast max $data_group
  corner_summary $out slow min $data_group

  # Reset recovery is listed apart from the data paths.
  if { [sta::is_path_group_name asynchronous] } {
    corner_summary $out slow max asynchronous
    corner_summary $out fast min asynchronous
  }
  close $out

  report_checks -scenes slow -path_delay max -path_group $data_group \
    -fields {slew cap fanout} -digits 3 >> $report_name
  report_checks -scenes fast -path_delay min -path_group $data_group \
    -fields {slew cap fanout} -digits 3 >> $report_name
}

set out [open $report_name w]
puts $out "design $::env(DESIGN_NAME) after synthesis, ideal clock, no wire parasitics"
puts $out "clock clk period [get_property [get_clocks clk] period] ns"
puts $out ""
close $out

timing_view "netlist as synthesized"

# The synthesized netlist leaves register outputs with thousands of loads
# unbuffered, which swamps every other path. We strip the mapper's buffers and
# let the resizer build fanout trees without placement, so the second view
# shows the logic depth the RTL owns.
remove_buffers
set out [open $report_name a]
fanout_table $out
close $out
repair_design -pre_placement
timing_view "after buffer trees without placement"

puts [exec cat $report_name]
