# ============================================================================
# signoff_report.tcl : routing and timing figures of the final layout
# ============================================================================

# ----------------------------------------------------------------------------
# Output file
# ----------------------------------------------------------------------------
set report_file $::env(REPORTS_DIR)/6_layout_checks.rpt
set channel [open $report_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill and tap cells are counted apart from the logic.
set physical_only [find_physical_only_masters]
set cells 0
set cell_area 0.0
set physical 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  }
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    incr physical
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set die [$block getDieArea]
set core [$block getCoreArea]
puts $channel "section cells"
puts $channel "cells $cells"
puts $channel "physical_cells $physical"
puts $channel "macros $macros"
puts $channel [format "cell_area_um2 %.1f" $cell_area]
puts $channel [format "die_um %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $channel [format "core_area_um2 %.1f" \
  [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts $channel "unrouted_net [$net getName]"
    }
  }
}
puts $channel "section routing"
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted"

# ----------------------------------------------------------------------------
# Timing by corner, clock and check
# ----------------------------------------------------------------------------
# Every endpoint is visited, so a check kind with no timed endpoint has no
# line at all and the layout check reports it as missing.
puts $channel "section timing"
foreach clock [all_clocks] {
  puts $channel [format "clock %s period_ns %.4f" [get_name $clock] [get_property $clock period]]
}
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach delay {max min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner_name \
      -group_path_count 1000000 -endpoint_path_count 1]
    set figures [dict create]
    foreach path_end $ends {
      if {[$path_end is_unconstrained]} {
        continue
      }
      set role [$path_end check_role]
      set clock [get_name [$path_end endpoint_clock]]
      if {$role in {recovery removal}} {
        set kind $role
      } elseif {$delay eq "max"} {
        set kind setup
      } else {
        set kind hold
      }
      set key "$clock $kind"
      set slack [expr {[$path_end slack] * 1e9}]
      if {![dict exists $figures $key]} {
        dict set figures $key [list 0 $slack 0.0]
      }
      lassign [dict get $figures $key] count worst total
      incr count
      if {$slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
      dict set figures $key [list $count $worst $total]
    }
    dict for {key value} $figures {
      lassign $key clock kind
      lassign $value count worst total
      puts $channel [format "timing corner %s clock %s check %s endpoints %d worst_ns %.4f tns_ns %.4f" \
        $corner_name $clock $kind $count $worst $total]
    }
  }
}

# An endpoint without a constraint means a port or clock the SDC missed.
set unconstrained 0
foreach path_end [find_timing_paths -unconstrained -path_delay max \
    -group_path_count 1000000 -endpoint_path_count 1] {
  if {[$path_end is_unconstrained]} {
    incr unconstrained
  }
}
puts $channel "unconstrained_endpoints $unconstrained"

puts $channel "section end"
close $channel

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------
foreach corner [sta::corners] {
  set corner_name [$corner name]
  set paths_file $::env(REPORTS_DIR)/6_worst_paths_$corner_name.rpt
  report_checks -path_delay max -corner $corner_name -group_path_count 5 \
    -fields {slew cap fanout} > $paths_file
  report_checks -path_delay min -corner $corner_name -group_path_count 5 \
    -fields {slew cap fanout} >> $paths_file
  report_checks -path_delay max -corner $corner_name \
    -to [all_registers -async_pins] -group_path_count 3 >> $paths_file
  report_checks -path_delay min -corner $corner_name \
    -to [all_registers -async_pins] -group_path_count 3 >> $paths_file
}
puts "Layout figures written to $report_file"
