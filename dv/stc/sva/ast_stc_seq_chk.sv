// ============================================================================
// ast_stc_seq_chk.sv : step starts, step overhead and hold grant
// ============================================================================

module ast_stc_seq_chk (
    clk,
    rst_n,
    ack_seen,
    step_table,
    cmd_abort,
    eng_go,
    eng_sel,
    eng_running,
    wd_start,
    wd_timeout,
    status_seq,
    count_run,
    sys_hold_req,
    sys_release
);

  `include "ast_stc_defs.vh"

  parameter integer NE = 1;
  parameter integer G = AST_STC_MIN_G;

  input logic clk;
  input logic rst_n;
  input logic ack_seen;
  input logic [AST_STC_TABLE_W-1:0] step_table;
  input logic cmd_abort;
  input logic eng_go;
  input logic [NE-1:0] eng_sel;
  input logic [NE-1:0] eng_running;
  input logic wd_start;
  input logic [AST_STC_TIMEOUT_W-1:0] wd_timeout;
  input logic [AST_STC_STATUS_SEQ_W-1:0] status_seq;
  input logic count_run;
  input logic sys_hold_req;
  input logic sys_release;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Status and step entry
  // ==========================================================================
  logic                                 busy;
  logic                                 field;
  logic [       AST_STC_STEP_IDX_W-1:0] step;
  logic [          AST_STC_ENTRY_W-1:0] entry;
  logic [                       NE-1:0] entry_engines;
  logic [        AST_STC_TIMEOUT_W-1:0] entry_timeout;

  assign busy = status_seq[AST_STC_ST_BUSY];
  assign field = status_seq[AST_STC_ST_FIELD];
  assign step = status_seq[AST_STC_ST_STEP_LSB+:AST_STC_STEP_IDX_W];
  assign entry = step_table[step*AST_STC_ENTRY_W+:AST_STC_ENTRY_W];
  assign entry_engines = entry[AST_STC_ENTRY_ENGINES_LSB+:NE];
  assign entry_timeout = entry[AST_STC_ENTRY_TIMEOUT_LSB+:AST_STC_TIMEOUT_W];

  // ==========================================================================
  // Step frame
  // ==========================================================================
  // A step runs from its start edge s to its end edge f, the first edge
  // after s with no engine of the step running. o = f - 1.
  logic                         in_step_q;
  logic                         step_end;
  logic [               NE-1:0] sel_q;
  logic [AST_STC_TIMEOUT_W-1:0] timeout_q;

  assign step_end = in_step_q && (eng_running == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_step_q <= 1'b0;
      sel_q     <= '0;
      timeout_q <= '0;
    end else if (eng_go) begin
      in_step_q <= 1'b1;
      sel_q     <= eng_sel;
      timeout_q <= wd_timeout;
    end else if (step_end) begin
      in_step_q <= 1'b0;
    end
  end

  a_go_is_wd_start :
  assert property (eng_go == wd_start);

  a_go_when_busy :
  assert property (eng_go |-> busy);

  a_go_between_steps :
  assert property (eng_go |-> !in_step_q);

  a_go_at_abort :
  assert property (eng_go |-> !cmd_abort);

  a_go_entry :
  assert property (eng_go |-> eng_sel == entry_engines && wd_timeout == entry_timeout);

  a_step_held :
  assert property (in_step_q && !step_end |-> eng_sel == sel_q && wd_timeout == timeout_q);

  a_running_in_step :
  assert property ((eng_running & ~eng_sel) == '0);

  // ==========================================================================
  // Step overhead
  // ==========================================================================
  // The first step starts G edges after the power-on request edge p or the
  // grant edge g, and every later one G edges after o of the step before.
  logic busy_q;
  logic armed_q;
  int   since_q;
  logic por_taken;
  logic anchor;
  int   since;

  assign por_taken = busy && !busy_q && !field;
  assign anchor = count_run || step_end || por_taken;
  assign since = count_run ? 0 : ((step_end || por_taken) ? 1 : since_q + 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      armed_q <= 1'b0;
      since_q <= 0;
    end else begin
      busy_q  <= busy;
      since_q <= (since > 1000) ? 1000 : since;
      if (anchor) armed_q <= 1'b1;
      else if (eng_go || !busy) armed_q <= 1'b0;
    end
  end

  a_overhead_no_early_go :
  assert property (eng_go |-> (armed_q || anchor) && since == G);

  a_overhead_exact :
  assert property ((armed_q || anchor) && since == G && busy && !cmd_abort |-> eng_go);

  // ==========================================================================
  // Hold request and grant
  // ==========================================================================
  logic ack_q;
  logic req_q;
  logic granted_q;
  logic release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q     <= 1'b0;
      req_q     <= 1'b0;
      granted_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      ack_q     <= ack_seen;
      req_q     <= sys_hold_req;
      release_q <= sys_release;
      if (!sys_hold_req) granted_q <= 1'b0;
      else if (count_run) granted_q <= 1'b1;
    end
  end

  a_req_after_ack_low :
  assert property (sys_hold_req && !req_q |-> !ack_q);

  a_grant_is_ack_rise :
  assert property (count_run |-> sys_hold_req && ack_seen && !granted_q);

  a_grant_first_ack :
  assert property (sys_hold_req && ack_seen && !granted_q && !cmd_abort |-> count_run);

  // An ABORT at the grant edge wins, so FIELD_RUNS does not count.
  a_no_grant_at_abort :
  assert property (cmd_abort && busy |-> !count_run);

  a_field_go_after_grant :
  assert property (eng_go && field |-> granted_q && sys_hold_req);

  a_release_holds :
  assert property (release_q |-> sys_release);

  a_known :
  assert property (!$isunknown({eng_go, eng_sel, wd_start, count_run, sys_hold_req, sys_release}));

endmodule
