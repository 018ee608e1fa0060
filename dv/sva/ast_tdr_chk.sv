// ============================================================================
// ast_tdr_chk.sv : serial register handshake assertions
// ============================================================================

// ============================================================================
// tck side
// ============================================================================
module ast_tdr_chk (
    input logic        tck,
    input logic        tdr_rst_n,
    input logic        link_rst_n,
    input logic        core_up,
    input logic        capture,
    input logic        shift,
    input logic        update,
    input logic        take,
    input logic        drop,
    input logic        busy,
    input logic        pending,
    input logic        pending_q,
    input logic        complete_q,
    input logic        issue_q,
    input logic        load_q,
    input logic        req_q,
    input logic [42:0] cmd_q,
    input logic [43:0] shift_q,
    input logic        valid_q,
    input logic        error_q,
    input logic [31:0] rdata_q,
    input logic        overrun_q,
    input logic        tdo
);

  default clocking cb @(posedge tck);
  endclocking

  // ==========================================================================
  // Reset guards
  // ==========================================================================
  // A simulation that starts with a reset already low gives no reset edge,
  // so the checks of each domain wait for a tck edge seen in its reset, and
  // checks that look back a cycle start one edge after the release.
  logic tdr_seen;
  logic link_seen;
  logic tdr_live_q;
  logic link_live_q;

  initial tdr_seen = 1'b0;
  initial link_seen = 1'b0;

  always @(posedge tck or negedge tdr_rst_n) begin
    if (!tdr_rst_n) tdr_seen <= 1'b1;
  end

  always @(posedge tck or negedge link_rst_n) begin
    if (!link_rst_n) link_seen <= 1'b1;
  end

  always_ff @(posedge tck or negedge tdr_rst_n) begin
    if (!tdr_rst_n) tdr_live_q <= 1'b0;
    else tdr_live_q <= tdr_seen;
  end

  always_ff @(posedge tck or negedge link_rst_n) begin
    if (!link_rst_n) link_live_q <= 1'b0;
    else link_live_q <= link_seen;
  end

  wire tdr_off = !tdr_rst_n || !tdr_seen || !tdr_live_q;
  wire link_off = !link_rst_n || !link_seen || !link_live_q;

  default disable iff (link_off);

  // ==========================================================================
  // Request toggle
  // ==========================================================================
  a_toggle_only_on_issue :
  assert property ($changed(req_q) |-> $past(issue_q))
  else $error("request toggled without a taken command");

  a_issue_toggles_once :
  assert property (issue_q |=> $changed(req_q))
  else $error("taken command did not toggle the request");

  a_issue_when_idle :
  assert property (issue_q |-> !pending && !pending_q && !complete_q && !load_q)
  else $error("second request issued before the last result was loaded");

  a_command_held_while_busy :
  assert property (busy && !take |=> $stable(cmd_q))
  else $error("command changed while its request was outstanding");

  // ==========================================================================
  // TAP reset
  // ==========================================================================
  // trst_n must leave the handshake alone, so an issued command is neither
  // cancelled nor repeated across the pulse.
  a_trst_keeps_request :
  assert property (!tdr_rst_n |=> $stable(req_q))
  else $error("request toggle changed during trst_n");

  a_trst_keeps_completion :
  assert property (!tdr_rst_n && complete_q |=> complete_q)
  else $error("completion lost during trst_n");

  a_no_take_in_trst :
  assert property (!tdr_rst_n |-> !take && !issue_q && !drop && !load_q)
  else $error("command taken or dropped, or result loaded, during trst_n");

  // ==========================================================================
  // Result and sticky bits
  // ==========================================================================
  a_load_from_completion :
  assert property (disable iff (link_off || tdr_off) load_q |-> $past(complete_q))
  else $error("result loaded without a completion");

  a_completion_loaded_once :
  assert property (disable iff (link_off || tdr_off) load_q |=> !load_q && !complete_q)
  else $error("completion loaded twice");

  a_valid_cleared_by_issue :
  assert property (disable iff (tdr_off) issue_q |=> !valid_q)
  else $error("VALID still set after a new command");

  a_valid_set_by_load :
  assert property (disable iff (tdr_off) load_q |=> valid_q)
  else $error("VALID not set by a loaded result");

  a_valid_rises_on_load :
  assert property (disable iff (tdr_off) $rose(valid_q) |-> $past(load_q))
  else $error("VALID set without a loaded result");

  a_result_changes_on_load :
  assert property (disable iff (tdr_off) $changed({error_q, rdata_q}) |-> $past(load_q))
  else $error("RDATA or ERROR changed without a loaded result");

  // NOT_READY falls only once VALID shows the command's result.
  a_ready_with_result :
  assert property (disable iff (link_off || tdr_off) $fell(busy) |-> valid_q)
  else $error("NOT_READY fell before VALID was set");

  a_drop_sets_overrun :
  assert property (disable iff (tdr_off) drop |=> overrun_q)
  else $error("dropped command did not set OVERRUN");

  a_update_not_with_shift :
  assert property (disable iff (tdr_off) !(update && (shift || capture)))
  else $error("TAP drove Update-DR together with Shift-DR or Capture-DR");

  a_tdo_is_bit0 :
  assert property (disable iff (tdr_off) tdo == shift_q[0])
  else $error("tdo differs from register bit 0");

  c_take :
  cover property (take);
  c_drop_busy :
  cover property (drop && busy);
  c_drop_in_reset :
  cover property (disable iff (tdr_off) update && !core_up);
  c_trst_while_pending :
  cover property (!tdr_rst_n && pending);
  c_completion_in_trst :
  cover property (!tdr_rst_n && complete_q);

endmodule

// ============================================================================
// clk side
// ============================================================================
module ast_tdr_link_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        req_sync,
    input logic        seen_q,
    input logic        take,
    input logic        busy_q,
    input logic        ack_q,
    input logic        tdr_grant,
    input logic        cmd_write,
    input logic [ 9:0] cmd_addr,
    input logic [31:0] cmd_wdata,
    input logic        tdr_write,
    input logic [ 9:0] tdr_addr,
    input logic [31:0] tdr_wdata
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Crossing
  // ==========================================================================
  // The command from the tck side must not move once its toggle is seen here.
  a_command_stable_after_toggle :
  assert property ((req_sync != seen_q) && !take |=> $stable({cmd_write, cmd_addr, cmd_wdata}))
  else $error("TDR command changed after its request toggle crossed");

  a_take_only_new_toggle :
  assert property (take |-> req_sync != seen_q)
  else $error("request taken without a new toggle");

  // A toggle that lands before the previous one was taken and acknowledged
  // would merge two commands into one.
  a_toggle_meets_idle_side :
  assert property ($changed(req_sync) |-> $past(req_sync == seen_q && !busy_q))
  else $error("request toggled again before the previous command was acknowledged");

  a_new_toggle_taken :
  assert property (req_sync != seen_q |-> take)
  else $error("new request toggle not taken at once");

  a_ack_only_on_grant :
  assert property ($changed(ack_q) |-> $past(tdr_grant && busy_q))
  else $error("acknowledge toggled without a register bus access");

  a_grant_only_when_busy :
  assert property (tdr_grant |-> busy_q)
  else $error("register bus access with no TDR command");

  // Every taken toggle is owed exactly one access and one acknowledge.
  a_one_access_per_toggle :
  assert property (seen_q == (ack_q ^ busy_q))
  else $error("TDR accesses differ from the commands taken");

  // ==========================================================================
  // Register bus request
  // ==========================================================================
  a_request_held :
  assert property (busy_q && !tdr_grant |=> busy_q && $stable({tdr_write, tdr_addr, tdr_wdata}))
  else $error("TDR bus request dropped or changed before its grant");

  a_one_access_per_take :
  assert property (tdr_grant |=> !busy_q)
  else $error("TDR command accessed the register bus twice");

  // An APB access phase follows a setup cycle, so the TDR waits one cycle at most.
  a_grant_within_two :
  assert property ($rose(busy_q) |-> ##[0:1] tdr_grant)
  else $error("TDR request not granted within two cycles");

  c_wait_one :
  cover property ($rose(busy_q) && !tdr_grant ##1 tdr_grant);
  c_take :
  cover property (take);

endmodule

bind ast_tdr ast_tdr_chk u_tdr_chk (
    .tck       (tck),
    .tdr_rst_n (tdr_rst_n),
    .link_rst_n(link_rst_n),
    .core_up   (core_up),
    .capture   (capture),
    .shift     (shift),
    .update    (update),
    .take      (take),
    .drop      (drop),
    .busy      (busy),
    .pending   (pending),
    .pending_q (pending_q),
    .complete_q(complete_q),
    .issue_q   (issue_q),
    .load_q    (load_q),
    .req_q     (req_q),
    .cmd_q     (cmd_q),
    .shift_q   (shift_q),
    .valid_q   (valid_q),
    .error_q   (error_q),
    .rdata_q   (rdata_q),
    .overrun_q (overrun_q),
    .tdo       (tdo)
);

bind ast_tdr_link ast_tdr_link_chk u_tdr_link_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_sync (req_sync),
    .seen_q   (seen_q),
    .take     (take),
    .busy_q   (busy_q),
    .ack_q    (ack_q),
    .tdr_grant(tdr_grant),
    .cmd_write(cmd_write),
    .cmd_addr (cmd_addr),
    .cmd_wdata(cmd_wdata),
    .tdr_write(tdr_write),
    .tdr_addr (tdr_addr),
    .tdr_wdata(tdr_wdata)
);
