// ============================================================================
// ast_sequencer_chk.sv : sequencer handshake, issue and timing assertions
// ============================================================================

module ast_sequencer_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [511:0] cfg_order,
    input logic [ 31:0] cfg_pause0,
    input logic [ 31:0] cfg_pause1,
    input logic         cmd_abort,
    input logic         stop_hit,
    input logic         stop_fs,
    input logic [  7:0] hold_req,
    input logic [  7:0] hold_ack,
    input logic [  7:0] test_mode,
    input logic [  2:0] ag_order,
    input logic         ag_down,
    input logic [  4:0] ag_i,
    input logic         ag_load,
    input logic         ag_step,
    input logic         ag_last,
    input logic         op_valid_is,
    input logic [  7:0] op_ports_is,
    input logic [ 39:0] op_num_is,
    input logic [  1:0] grp_lat,
    input logic [  1:0] run_mode,
    input logic         run_transparent,
    input logic         pass_start,
    input logic         resume_set,
    input logic [ 39:0] resume_op,
    input logic         st_busy,
    input logic         st_done,
    input logic         st_stopped,
    input logic         st_wait_drain,
    input logic         st_aborted,
    input logic [  7:0] st_untested,
    input logic [  2:0] state,
    input logic         running,
    input logic         stopping,
    input logic         halt_issue,
    input logic         pass_end,
    input logic [  2:0] drain_count,
    input logic         abort_now,
    input logic         want_head,
    input logic         issue_done,
    input logic         head_valid,
    input logic         take_pause,
    input logic         head_pause_sel,
    input logic [ 31:0] pause_count,
    input logic         pause_count_one,
    input logic         pause0_set,
    input logic         pause1_set,
    input logic         pausing,
    input logic         cur_valid,
    input logic         cur_addr_done,
    input logic         head_end,
    input logic         head_pauses,
    input logic         run_start,
    input logic         pass_rerun,
    input logic         start_command,
    input logic         continue_command,
    input logic [  3:0] start_code,
    input logic         grant,
    input logic [  4:0] fifo_count
);

  `include "ast_defs.vh"

  // sequencer state codes
  localparam logic [2:0] STATE_WAIT = 3'd1;
  localparam logic [2:0] STATE_RUN = 3'd2;
  localparam logic [2:0] STATE_HALT = 3'd3;
  localparam logic [2:0] STATE_ABORT = 3'd4;

  // --------------------------------------------------------------------------
  // Observers
  // --------------------------------------------------------------------------
  // cycles since the last op in stage I, saturating
  logic [ 7:0] since_op;
  // a pause is running and its length
  logic        pause_open;
  logic [31:0] pause_len;
  logic [31:0] pause_gap;
  // the current pass has issued at least one op
  logic        pass_has_op;
  // cycles without an op since the last op, saturating
  logic [32:0] op_gap;
  // an ABORT acted since the last pass start
  logic        abort_seen;
  // an ABORT acted at the last edge
  logic        abort_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_op    <= 8'hFF;
      pause_open  <= 1'b0;
      pause_len   <= 32'd0;
      pause_gap   <= 32'd0;
      pass_has_op <= 1'b0;
      op_gap      <= 33'd0;
      abort_seen  <= 1'b0;
      abort_last  <= 1'b0;
    end else begin
      if (op_valid_is) since_op <= 8'd0;
      else if (since_op != 8'hFF) since_op <= since_op + 8'd1;

      // An ABORT or a stop may cut a pause short, and no op ends it then. A
      // pause taken at the edge x where an ABORT acts is never run, so it is
      // not opened. An op may still load stage I at x and is seen at x + 1,
      // so an ABORT closes an open pause one edge after x, and that op ends
      // the pause as any other.
      if (take_pause && !abort_now) begin
        pause_open <= 1'b1;
        pause_len  <= head_pause_sel ? cfg_pause1 : cfg_pause0;
        pause_gap  <= 32'd0;
      end else if (pause_open && (op_valid_is || abort_last || halt_issue || pass_start)) begin
        pause_open <= 1'b0;
      end else if (pause_open) begin
        pause_gap <= pause_gap + 32'd1;
      end

      if (pass_start) pass_has_op <= 1'b0;
      else if (op_valid_is) pass_has_op <= 1'b1;

      if (op_valid_is) op_gap <= 33'd0;
      else if (op_gap != {33{1'b1}}) op_gap <= op_gap + 33'd1;

      if (pass_start) abort_seen <= 1'b0;
      else if (abort_now) abort_seen <= 1'b1;

      abort_last <= abort_now;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Hold handshake
  // --------------------------------------------------------------------------
  a_test_mode_held :
  assert property ((test_mode & ~hold_req) == 8'd0);

  a_grant_needs_ack :
  assert property ($rose(
      |test_mode
  ) |-> $past(
      hold_req != 8'd0 && (hold_ack & hold_req) == hold_req
  ));

  a_test_mode_whole_group :
  assert property ($rose(|test_mode) |-> test_mode == hold_req);

  a_hold_group_switch :
  assert property (hold_req != $past(
      hold_req
  ) |-> hold_req == 8'd0 || $past(
      hold_req
  ) == 8'd0 || (hold_req & $past(
      hold_req
  )) == 8'd0);

  a_issue_in_test_mode :
  assert property (op_valid_is |-> op_ports_is != 8'd0 && (test_mode & op_ports_is) == op_ports_is);

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  a_busy_done :
  assert property (!(st_busy && st_done));
  a_halt_busy :
  assert property ((st_stopped || st_wait_drain) |-> st_busy);
  a_halt_one :
  assert property (!(st_stopped && st_wait_drain));
  a_no_issue_halted :
  assert property ((st_stopped || st_wait_drain) |-> !op_valid_is);
  a_no_issue_idle :
  assert property (!st_busy |-> !op_valid_is);

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  // The look-ahead has the next segment ready whenever issue asks for it.
  a_lookahead_ready :
  assert property (running && !halt_issue && want_head |-> head_valid);

  // Between the first and last op of a pass an op issues every cycle,
  // except for pause cycles and after a stop.
  a_one_op_per_cycle :
  assert property (
      running && !halt_issue && !abort_now && cur_valid &&
          !(cur_addr_done && ag_last && (head_end || head_pauses)) |=> op_valid_is);

  // the transparent engine issues its own ops
  a_op_after_grant :
  assert property ($rose(
      |test_mode
  ) && cfg_order[31:30] == 2'd0 && !run_transparent |=> op_valid_is);

  a_op_numbers :
  assert property (op_valid_is && $past(
      op_valid_is
  ) && !$past(
      pass_start
  ) |-> op_num_is == $past(
      op_num_is
  ) + 40'd1);

  // The next segment is shown to the address generator a cycle before its load.
  a_ag_setup :
  assert property (ag_load |-> $past(
      head_valid
  ) && $stable(
      ag_order
  ) && $stable(
      ag_down
  ) && $stable(
      ag_i
  ));

  a_ag_strobes :
  assert property (!(ag_load && ag_step));

  // --------------------------------------------------------------------------
  // Pauses
  // --------------------------------------------------------------------------
  // the sequencer's late copy of the pause registers matches them in a pass
  a_pause_copy :
  assert property (running |-> pause0_set == (cfg_pause0 != 32'd0) &&
      pause1_set == (cfg_pause1 != 32'd0));

  // a pause is loaded with its register value and ends at a count of 1
  a_pause_load :
  assert property (take_pause |=> pause_count == $past(head_pause_sel ? cfg_pause1 : cfg_pause0));

  a_pause_end_flag :
  assert property (pausing |-> pause_count != 32'd0 && pause_count_one == (pause_count == 32'd1));

  a_pause_not_long :
  assert property (pause_open && !op_valid_is |-> pause_gap < pause_len);
  a_pause_exact :
  assert property (pause_open && op_valid_is |-> pause_gap == pause_len);

  // Between two ops of a pass an op issues every cycle, except for exactly
  // the length of a pause. A stop, a resume and a group change start a new
  // pass, and an ABORT issues nothing more.
  a_gap_is_pause :
  assert property (op_valid_is && pass_has_op && op_gap != 33'd0 |->
      pause_open && op_gap == {1'b0, pause_len});

  // The pause proof's invariants, in a normal-mode pass without an ABORT,
  // where a pause can only end by its count.
  wire pause_quiet = run_mode == AST_MODE_NORMAL && !abort_seen;

  a_pausing_gap :
  assert property (pause_quiet && pausing |-> pause_open && !op_valid_is);

  a_pausing_state :
  assert property (pause_quiet && pausing |-> state == STATE_RUN && !stopping && !issue_done &&
      !cur_valid && head_valid && !head_end);

  a_pausing_count :
  assert property (pause_quiet && pausing |-> pause_gap + pause_count == pause_len &&
      pause_count <= pause_len && pause_count != 32'd0);

  a_pause_open_pausing :
  assert property (pause_quiet && pause_open |-> pausing || op_valid_is);

  int pause_gaps = 0;

  always @(posedge clk) if (rst_n && op_valid_is && pass_has_op && op_gap != 33'd0) pause_gaps++;

  final $display("ast_sequencer_chk: %0d gaps between ops checked as pauses", pause_gaps);

  // --------------------------------------------------------------------------
  // Stop, abort and release
  // --------------------------------------------------------------------------
  a_stop_blocks_issue :
  assert property (stopping |-> !op_valid_is);

  // The starts are built apart for each value of bus_valid, and must equal
  // the decisions on the selected command.
  logic resume_continue;
  logic resume_rerun;
  assign resume_continue = state == STATE_HALT && st_stopped && continue_command && !abort_now;
  assign resume_rerun = state == STATE_HALT && st_wait_drain && fifo_count == 5'd0 && !abort_now;

  a_run_start_split :
  assert property (run_start == (start_command && !st_busy && start_code == 4'd0))
  else $error("run start differs from the selected command");

  a_pass_start_split :
  assert property (pass_start == (grant || resume_continue || resume_rerun) &&
                   pass_rerun == (resume_continue || resume_rerun))
  else $error("pass start differs from the selected command");

  a_grant_state :
  assert property (grant |-> state == STATE_WAIT && !abort_now)
  else $error("grant outside the wait for a grant");

  // The run control reads the stop without the start terms, which holds
  // because no start acts while a pass runs.
  a_no_start_while_running :
  assert property (running |-> !pass_start && st_busy)
  else $error("a pass or run start while a pass runs");

  a_stop_edge :
  assert property (stop_fs && running && run_mode != 2'd0 |=> !op_valid_is);

  a_halt_after_drain :
  assert property ($rose(st_stopped || st_wait_drain) |-> since_op >= 8'(grp_lat) + 8'd4 - 8'd1);

  a_resume_set_halts :
  assert property (resume_set |=> st_stopped || st_wait_drain);

  a_resume_op :
  assert property (resume_set && pass_has_op |-> resume_op == op_num_is + 40'd1);

  // A stop decided by the records of the last op holds the group instead of
  // releasing it.
  a_stop_at_pass_end :
  assert property (pass_end && stop_hit && run_mode != AST_MODE_NORMAL |=> hold_req == $past(
      hold_req
  ) && test_mode == $past(
      test_mode
  ) && (run_mode == AST_MODE_STOP ? st_stopped : st_wait_drain));

  a_stop_at_pass_end_resume :
  assert property (pass_end && stop_hit && run_mode != AST_MODE_NORMAL |-> resume_set);

  a_no_release_on_stop :
  assert property (running && stop_hit && run_mode != AST_MODE_NORMAL |=> $stable(test_mode));

  a_pass_end_in_normal :
  assert property (pass_end && run_mode == AST_MODE_NORMAL |-> !resume_set);

  c_stop_at_pass_end :
  cover property (pass_end && stop_hit && run_mode != AST_MODE_NORMAL);

  c_abort_at_pass_end :
  cover property (abort_now && running && issue_done && drain_count == 3'd0);

  for (genvar lat = 0; lat < 4; lat++) begin : g_lat
    a_abort_release :
    assert property (
        abort_now && grp_lat == lat |->
            ##2 (!op_valid_is) [* (lat + 3)]
            ##1 (hold_req == 8'd0 && st_done && st_aborted && !st_busy));

    a_abort_held :
    assert property (abort_now && grp_lat == lat |-> ##(lat+4) hold_req != 8'd0);

    a_abort_untested :
    assert property (abort_now && grp_lat == lat |-> ##(lat+5) (st_untested & $past(
        hold_req, lat + 5
    )) == $past(
        hold_req, lat + 5
    ));

    // every stop decision ends in STOPPED, WAIT_DRAIN or an abort
    a_stop_not_lost :
    assert property (running && stop_hit && run_mode != AST_MODE_NORMAL && grp_lat == lat |->
        ##[1:lat + 5] (st_stopped || st_wait_drain || state == STATE_ABORT));

    a_release_timing :
    assert property ($fell(
        |test_mode
    ) && !st_aborted && $past(
        grp_lat
    ) == lat && $past(
        pass_has_op
    ) |-> $past(
        op_valid_is, lat + 4
    ) && since_op == 8'(lat + 3));
  end

endmodule

bind ast_sequencer ast_sequencer_chk u_ast_sequencer_chk (
    .*,
    .cmd_abort(abort_command)
);
