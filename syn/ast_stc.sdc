# ============================================================================
# ast_stc.sdc : clock and port timing of the self-test controller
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

# The APB read data and error are decoded from the access cycle's address in
# the same cycle, so the bus gets a smaller share of the period on both sides.
set apb_in_max     3.0
set apb_out_max    3.0

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
set apb_inputs [get_ports {psel penable pwrite paddr pwdata pstrb pprot}]
set_input_delay -clock clk -max $apb_in_max $apb_inputs
set_input_delay -clock clk -min $pin_in_min $apb_inputs

# The engine, power-on and acknowledge inputs enter two-flop synchronizers.
# They keep the pin budget, so the wire to the first flop stays short.
set pin_inputs [get_ports {rst_n por_go eng_done eng_pass sys_hold_ack}]
set_input_delay -clock clk -max $pin_in_max $pin_inputs
set_input_delay -clock clk -min $pin_in_min $pin_inputs

# ----------------------------------------------------------------------------
# Outputs
# ----------------------------------------------------------------------------
set apb_outputs [get_ports {prdata pready pslverr}]
set_output_delay -clock clk -max $apb_out_max $apb_outputs
set_output_delay -clock clk -min $pin_out_min $apb_outputs

set pin_outputs [get_ports {eng_start sys_release sys_hold_req done pass fault_crit fault_noncrit irq}]
set_output_delay -clock clk -max $pin_out_max $pin_outputs
set_output_delay -clock clk -min $pin_out_min $pin_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [concat $apb_inputs $pin_inputs]
set_load 0.010 [all_outputs]

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------
# The reset tree is not buffered before placement, so recovery and removal at
# the asynchronous clear pins are left untimed in synthesis and only data
# pins are timed.
set_false_path -to [all_registers -async_pins]
