# ============================================================================
# ast_psn.sdc : clock and port timing of the scan network
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period   10.417

create_clock -name clk -period $clk_period [get_ports clk]

# Jitter and skew allowance until the clock tree is built
set_clock_uncertainty -setup 0.30 [get_clocks clk]
set_clock_uncertainty -hold  0.10 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Maximum delays are the time taken outside the block, counted from the clock
# edge. Minimum input delays are the earliest change after the edge, and
# minimum output delays are minus the hold time of the receiver.
set pin_in_max     4.0
set pin_in_min     0.3
set pin_out_max    4.0
set pin_out_min   -0.2

# The fuse macro's read data arrives late in the cycle.
set fuse_in_max    5.5
set fuse_in_min    0.5

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
set pin_inputs [get_ports {rst_n in_valid in_data scan_out fail_valid fail_addr fail_bits}]
set_input_delay -clock clk -max $pin_in_max $pin_inputs
set_input_delay -clock clk -min $pin_in_min $pin_inputs

set_input_delay -clock clk -max $fuse_in_max [get_ports fuse_rd_data]
set_input_delay -clock clk -min $fuse_in_min [get_ports fuse_rd_data]

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
set pin_outputs [get_ports {out_valid out_data repair_done scan_en scan_shift capture_en scan_in
                            rep_row_en rep_row_addr rep_col_en rep_col_io
                            fuse_rd_en fuse_rd_addr fuse_pgm_en fuse_pgm_addr}]
set_output_delay -clock clk -max $pin_out_max $pin_outputs
set_output_delay -clock clk -min $pin_out_min $pin_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set data_inputs [concat $pin_inputs [get_ports fuse_rd_data]]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.010 [all_outputs]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# The reset tree is not buffered before placement, so recovery and removal at
# the asynchronous clear pins are left untimed in synthesis and only data
# pins are timed.
set_false_path -to [all_registers -async_pins]
