# ============================================================================
# final_report.tcl : layout figures and port delays of the logic BIST
# ============================================================================

source $::env(DESIGN_DIR)/../layout/signoff_report.tcl

# ----------------------------------------------------------------------------
# Constraints held by the final timing
# ----------------------------------------------------------------------------
# The engine has no query for a port's delays, so the constraints it holds
# are written out and read back. A delay line without -min or -max sets both.
set constraints_file $::env(REPORTS_DIR)/6_port_constraints.sdc
write_sdc $constraints_file
set channel [open $constraints_file r]
set constraints [string map [list "\\\n" " "] [read $channel]]
close $channel

set given [dict create]
foreach line [split $constraints "\n"] {
  if {![regexp {^set_(input|output)_delay\s+(-?[0-9.]+)\s+(.*)$} $line -> direction value rest]} {
    continue
  }
  if {![regexp {\[get_ports \{([^\}]+)\}\]} $rest -> names]
      && ![regexp {\[get_ports ([^\s\{\]]+)\]} $rest -> names]} {
    error "final_report.tcl: no port in the constraint '$line'"
  }
  set delays {}
  if {[string first "-min" $rest] >= 0} {
    lappend delays min
  }
  if {[string first "-max" $rest] >= 0} {
    lappend delays max
  }
  if {$delays eq {}} {
    set delays {min max}
  }
  foreach name $names {
    foreach delay $delays {
      dict set given $name $delay $value
    }
  }
}

# ----------------------------------------------------------------------------
# Port table
# ----------------------------------------------------------------------------
# Every port but the clock needs a minimum and a maximum delay. The slack
# columns are the worst of the port's constrained paths at each corner, and a
# port without such a path (an unused input) shows a dash.
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

proc port_worst_slack {port direction delay corner} {
  if {$direction eq "input"} {
    set ends [find_timing_paths -from $port -path_delay $delay -corner $corner \
      -group_path_count 1 -endpoint_path_count 1]
  } else {
    set ends [find_timing_paths -to $port -path_delay $delay -corner $corner \
      -group_path_count 1 -endpoint_path_count 1]
  }
  set worst ""
  foreach path_end $ends {
    if {[$path_end is_unconstrained]} {
      continue
    }
    set slack [expr {[$path_end slack] * 1e9}]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

set report_file $::env(REPORTS_DIR)/6_port_delays.rpt
set channel [open $report_file w]
set corners {}
foreach corner [sta::corners] {
  lappend corners [$corner name]
}
puts $channel "section ports"
set header [format "%-16s %-7s %8s %8s" port dir min_ns max_ns]
foreach corner $corners {
  append header [format " %10s %10s" ${corner}_setup ${corner}_hold]
}
puts $channel "# $header"

set port_count 0
set without_min 0
set without_max 0
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  set by_name [dict create]
  foreach port $ports {
    dict set by_name [get_full_name $port] $port
  }
  foreach name [lsort [dict keys $by_name]] {
    set port [dict get $by_name $name]
    if {$name in $clock_ports} {
      continue
    }
    incr port_count
    set line [format "port %-16s %-7s" $name $direction]
    foreach delay {min max} {
      if {[dict exists $given $name $delay]} {
        append line [format " %8.3f" [dict get $given $name $delay]]
      } else {
        append line [format " %8s" none]
        incr without_$delay
      }
    }
    foreach corner $corners {
      foreach delay {max min} {
        set worst [port_worst_slack $port $direction $delay $corner]
        if {$worst eq ""} {
          append line [format " %10s" -]
        } else {
          append line [format " %10.3f" $worst]
        }
      }
    }
    puts $channel $line
  }
}
puts $channel "ports $port_count"
puts $channel "ports_without_min $without_min"
puts $channel "ports_without_max $without_max"
puts $channel "section end"
close $channel
puts "Port delays written to $report_file"
