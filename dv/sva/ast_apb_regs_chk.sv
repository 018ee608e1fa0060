// ============================================================================
// ast_apb_regs_chk.sv : register file and pending start assertions
// ============================================================================

module ast_apb_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        bus_valid,
    input logic [11:2] bus_addr,
    input logic        bus_write,
    input logic [ 3:0] bus_strb,
    input logic [31:0] bus_wdata,
    input logic        bus_err,
    input logic        sel_ctrl,
    input logic        sel_status,
    input logic        sel_pause0,
    input logic        sel_order,
    input logic        sel_fail_pop,
    input logic        sel_config,
    input logic        st_busy,
    input logic        por_start,
    input logic        start_pending,
    input logic        cmd_start,
    input logic        cmd_abort,
    input logic [24:0] read_selects
);

  default clocking cb @(posedge clk);
  endclocking

  // The register selects are flops decoded from the next bus address, so in
  // every access cycle they must equal a decode of the bus address itself.
  // The read data is an OR of the selected registers, so no two read
  // selects may be set together.
  a_read_selects_onehot :
  assert property (disable iff (!rst_n) $onehot0(read_selects))
  else $error("two register read selects at once");

  a_select_ctrl :
  assert property (disable iff (!rst_n) bus_valid |-> sel_ctrl == (bus_addr == 10'h001));

  a_select_status :
  assert property (disable iff (!rst_n) bus_valid |-> sel_status == (bus_addr == 10'h002));

  a_select_pause0 :
  assert property (disable iff (!rst_n) bus_valid |-> sel_pause0 == (bus_addr == 10'h008));

  a_select_order :
  assert property (disable iff (!rst_n) bus_valid |-> sel_order == (bus_addr[11:6] == 6'h01));

  a_select_fail_pop :
  assert property (disable iff (!rst_n) bus_valid |-> sel_fail_pop == (bus_addr == 10'h02B));

  // --------------------------------------------------------------------------
  // Check age, kept here apart from the design's own count
  // --------------------------------------------------------------------------
  // age is the number of edges since the last configuration write that took
  // effect, up to 3. A start may act at an edge that comes three or more
  // edges after that write, which is age 2 or more in the cycle before it.
  logic [1:0] age;
  logic       por_sample;

  wire config_taken = bus_valid && bus_write && sel_config && !st_busy && !start_pending;
  wire settled_now = (age >= 2'd2) && !config_taken;
  wire por_rise = por_start && !por_sample;
  wire ctrl_start = bus_valid && bus_write && sel_ctrl && bus_strb[0] && bus_wdata[0];
  wire idle_request = !st_busy && (ctrl_start || por_rise);
  wire ctrl_abort = bus_valid && bus_write && sel_ctrl && bus_strb[0] && bus_wdata[1];

  // an ABORT written while the start is pending
  logic abort_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age        <= 2'd3;
      por_sample <= 1'b0;
      abort_seen <= 1'b0;
    end else begin
      por_sample <= por_start;
      abort_seen <= start_pending && (abort_seen || ctrl_abort);
      if (config_taken) age <= 2'd0;
      else if (age != 2'd3) age <= age + 2'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Pending start
  // --------------------------------------------------------------------------
  a_start_never_unsettled :
  assert property (disable iff (!rst_n) cmd_start && !st_busy |-> settled_now)
  else $error("a start acted before the program check of the last write was complete");

  a_pending_acts_when_settled :
  assert property (disable iff (!rst_n) start_pending && settled_now |-> cmd_start)
  else $error("a pending start did not act in the cycle its check completed");

  a_request_pends :
  assert property (disable iff (!rst_n) idle_request && !settled_now |=> start_pending)
  else $error("an idle start request before the check was complete is not pending");

  a_request_acts :
  assert property (disable iff (!rst_n) idle_request && settled_now |-> cmd_start)
  else $error("an idle start request with a complete check did not act at once");

  a_pending_clears :
  assert property (disable iff (!rst_n) start_pending && cmd_start |=> !start_pending)
  else $error("a start stayed pending after it acted");

  a_pending_only_idle :
  assert property (disable iff (!rst_n) start_pending |-> !st_busy)
  else $error("a start is pending while busy");

  a_held_abort_acts :
  assert property (disable iff (!rst_n) start_pending && cmd_start && (abort_seen || ctrl_abort) |=>
      !st_busy || cmd_abort)
  else $error("an ABORT written while the start was pending did not act after the start");

  a_config_refused_pending :
  assert property (disable iff (!rst_n) bus_valid && bus_write && sel_config && start_pending |->
      bus_err)
  else $error("a configuration write was accepted while a start was pending");

endmodule

bind ast_apb_regs ast_apb_regs_chk u_ast_apb_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bus_valid    (bus_valid),
    .bus_addr     (bus_addr),
    .bus_write    (bus_write),
    .bus_strb     (bus_strb),
    .bus_wdata    (bus_wdata),
    .bus_err      (bus_err),
    .sel_ctrl     (sel_ctrl),
    .sel_status   (sel_status),
    .sel_pause0   (sel_pause0),
    .sel_order    (sel_order),
    .sel_fail_pop (sel_fail_pop),
    .sel_config   (sel_config),
    .st_busy      (st_busy),
    .por_start    (por_start),
    .start_pending(start_pending),
    .cmd_start    (cmd_start),
    .cmd_abort    (cmd_abort),
    .read_selects ({
      sel_id, sel_ctrl, sel_status, sel_untested, sel_blocked,
      sel_skip_lo, sel_skip_hi, sel_resume_lo, sel_resume_hi,
      sel_fail_info, sel_fail_addr, sel_fail_bits0, sel_fail_bits1, sel_fail_bits2,
      sel_fail_pos_lo, sel_fail_pos_hi, sel_fail_total, sel_fail_rows,
      sel_misr0, sel_misr1, sel_misr2, sel_tr_window, sel_tr_status, sel_io_count,
      sel_config
    })
);
