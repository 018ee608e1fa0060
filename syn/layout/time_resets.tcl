# ============================================================================
# time_resets.tcl : time recovery and removal from the clock tree on
# ============================================================================

# The SDC cuts every path to the asynchronous clear pins, because the reset
# nets carry no buffers before placement. The repair after placement has
# buffered them by now, so the cut is removed before the clock tree is built.
# The timing repair after the tree, the router and the final reports then
# see recovery and removal, and the SDC written by this stage no longer holds
# the cut.
unset_path_exceptions -to [all_registers -async_pins]
puts "Recovery and removal timed at [llength [all_registers -async_pins]] asynchronous pins"
