# ============================================================================
# ast_mbist.sdc : clocks and port timing of the BIST controller
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set clk_period   10.417
set tck_period   40.0

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# Jitter and skew allowance until the clock trees are built
set_clock_uncertainty -setup 0.30 [get_clocks clk]
set_clock_uncertainty -hold  0.10 [get_clocks clk]
set_clock_uncertainty -setup 0.50 [get_clocks tck]
set_clock_uncertainty -hold  0.10 [get_clocks tck]

# The two clocks are asynchronous, and every signal between them passes the
# two-flop synchronizer wrapper (a toggle or a word held stable until its
# toggle has crossed). No path between the domains is timed, so the groups are
# cut here instead of with false paths per signal.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Maximum delays are the time taken outside the block, counted from the clock
# edge. Minimum input delays are the earliest change after the edge, and
# minimum output delays are minus the hold time of the receiver.
set bus_in_max     4.0
set bus_in_min     0.3
set bus_out_max    4.0
set bus_out_min   -0.2

set func_in_max    4.0
set func_in_min    0.3
set func_out_max   3.0
set func_out_min  -0.2

set sram_in_max    5.5
set sram_in_min    0.5
set sram_out_max   2.0
set sram_out_min  -0.3

set tap_in_max    12.0
set tap_in_min     1.0
set tap_out_max    4.0
set tap_out_min   -1.0

# ----------------------------------------------------------------------------
# clk domain inputs
# ----------------------------------------------------------------------------
set bus_inputs [get_ports {rst_n por_start psel penable pwrite paddr pwdata pstrb pprot hold_ack}]
set_input_delay -clock clk -max $bus_in_max $bus_inputs
set_input_delay -clock clk -min $bus_in_min $bus_inputs

set func_inputs [get_ports {func_req func_we func_addr func_wdata func_wmask}]
set_input_delay -clock clk -max $func_in_max $func_inputs
set_input_delay -clock clk -min $func_in_min $func_inputs

set_input_delay -clock clk -max $sram_in_max [get_ports mem_rdata]
set_input_delay -clock clk -min $sram_in_min [get_ports mem_rdata]

# ----------------------------------------------------------------------------
# clk domain outputs
# ----------------------------------------------------------------------------
set bus_outputs [get_ports {done pass prdata pready pslverr hold_req \
                             fail_event_valid fail_event_addr fail_event_bits}]
set_output_delay -clock clk -max $bus_out_max $bus_outputs
set_output_delay -clock clk -min $bus_out_min $bus_outputs

set_output_delay -clock clk -max $func_out_max [get_ports func_rdata]
set_output_delay -clock clk -min $func_out_min [get_ports func_rdata]

set sram_outputs [get_ports {mem_req mem_we mem_addr mem_wdata mem_wmask}]
set_output_delay -clock clk -max $sram_out_max $sram_outputs
set_output_delay -clock clk -min $sram_out_min $sram_outputs

# ----------------------------------------------------------------------------
# Functional bypass
# ----------------------------------------------------------------------------
# The collar passes func_* to mem_* through one multiplexer and mem_rdata to
# func_rdata as a wire, so both are timed from port to port by the delays
# above. Inside the block func_* to mem_* may take 10.417 - 4.0 - 2.0 - 0.3
# = 4.1 ns and mem_rdata to func_rdata 10.417 - 5.5 - 3.0 - 0.3 = 1.6 ns.
# No exception is set on these paths.

# ----------------------------------------------------------------------------
# tck domain ports
# ----------------------------------------------------------------------------
set tap_inputs [get_ports {trst_n tdr_sel tdr_capture tdr_shift tdr_update tdi}]
set_input_delay -clock tck -max $tap_in_max $tap_inputs
set_input_delay -clock tck -min $tap_in_min $tap_inputs

# The TAP retimes tdo on the falling edge of tck, so tdo is timed to that edge.
set_output_delay -clock tck -clock_fall -max $tap_out_max [get_ports tdo]
set_output_delay -clock tck -clock_fall -min $tap_out_min [get_ports tdo]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set data_inputs [concat $bus_inputs $func_inputs [get_ports mem_rdata] $tap_inputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# The reset trees are not buffered before placement, so recovery and removal
# at the asynchronous clear pins are left untimed here and only data pins are
# timed. The layout buffers the resets during the repair after placement and
# removes this exception before the clock tree is built
# (layout/time_resets.tcl), so the timing repair after the tree and the final
# reports cover recovery and removal.
set_false_path -to [all_registers -async_pins]
