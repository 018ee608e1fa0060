# ============================================================================
# final_report.tcl : layout figures and timing checks of the controller
# ============================================================================

# The logic BIST's final script names no port of its own block, so it writes
# the layout figures and the port table of this block as well.
source $::env(DESIGN_DIR)/../layout_lbist/final_report.tcl

# ----------------------------------------------------------------------------
# Exceptions held by the final timing
# ----------------------------------------------------------------------------
# The constraints written by the port table are read again. Every exception
# left in them is listed, so the layout check can hold them against the ones
# the block is allowed.
set exception_commands {set_false_path set_multicycle_path set_max_delay set_min_delay
  set_disable_timing set_case_analysis}
set channel [open $::env(REPORTS_DIR)/6_port_constraints.sdc r]
set constraints [string map [list "\\\n" " "] [read $channel]]
close $channel

set report_file $::env(REPORTS_DIR)/6_stc_checks.rpt
set channel [open $report_file w]
puts $channel "section exceptions"
set exceptions 0
foreach line [split $constraints "\n"] {
  set command [lindex [split [string trim $line]] 0]
  if {$command in $exception_commands} {
    incr exceptions
    puts $channel "exception [string trim $line]"
  }
}
puts $channel "exceptions $exceptions"

# ----------------------------------------------------------------------------
# Asynchronous clear pins
# ----------------------------------------------------------------------------
# The layout check compares this count with the recovery and removal
# endpoints of each corner, so a clear pin that lost its timing is found.
puts $channel "section resets"
puts $channel "registers [llength [all_registers]]"
puts $channel "async_pins [llength [all_registers -async_pins]]"
puts $channel "section end"
close $channel
puts "Exceptions and clear pins written to $report_file"
