// ============================================================================
// ast_psn_scan_host_chk.sv : shift, capture and counter assertions
// ============================================================================

module ast_psn_scan_host_chk #(
    parameter int FAIL_COUNT_W = 16
) (
    clk,
    rst_n,
    reg_wr,
    reg_idx,
    reg_wdata,
    frame_end,
    frame_capture,
    frame_last_shift,
    enable_q,
    settle_q,
    wait_q,
    scan_en,
    scan_shift,
    capture_en,
    shifts_q,
    fail_count_q
);

  `include "ast_psn_defs.vh"

  localparam integer COUNT_W = AST_PSN_SETTLE_W + 2;
  localparam logic [AST_PSN_REG_W-1:0] SHIFTS_MAX = '1;
  localparam logic [FAIL_COUNT_W-1:0] FAIL_COUNT_MAX = '1;

  input logic clk;
  input logic rst_n;
  input logic reg_wr;
  input logic [AST_PSN_IDX_W-1:0] reg_idx;
  input logic [AST_PSN_REG_W-1:0] reg_wdata;
  input logic frame_end;
  input logic frame_capture;
  input logic frame_last_shift;
  input logic enable_q;
  input logic [AST_PSN_SETTLE_W-1:0] settle_q;
  input logic [AST_PSN_WAIT_W-1:0] wait_q;
  input logic scan_en;
  input logic scan_shift;
  input logic capture_en;
  input logic [AST_PSN_REG_W-1:0] shifts_q;
  input logic [FAIL_COUNT_W-1:0] fail_count_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Sequence tracker
  // ==========================================================================
  // Follows a sequence from the shift of a last shift frame with the
  // settings seen in its shift cycle. A settings write in the middle does
  // not reach the running sequence, and a disable ends it.
  logic past_valid;
  logic shift_frame_q;
  logic last_shift_q;
  logic seq_on;
  logic [COUNT_W-1:0] seq_k;
  logic [AST_PSN_SETTLE_W-1:0] seq_s;
  logic [AST_PSN_WAIT_W-1:0] seq_q;
  logic [COUNT_W-1:0] low_end;
  logic [COUNT_W-1:0] total;

  assign low_end = COUNT_W'(seq_s) + COUNT_W'(seq_q) + 1'b1;
  assign total   = 2 * COUNT_W'(seq_s) + COUNT_W'(seq_q) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid    <= 1'b0;
      shift_frame_q <= 1'b0;
      last_shift_q  <= 1'b0;
      seq_on        <= 1'b0;
      seq_k         <= '0;
      seq_s         <= '0;
      seq_q         <= '0;
    end else begin
      past_valid    <= 1'b1;
      shift_frame_q <= frame_end && !frame_capture;
      last_shift_q  <= frame_end && !frame_capture && frame_last_shift;
      if (scan_shift && last_shift_q) begin
        seq_on <= 1'b1;
        seq_k  <= 1;
        seq_s  <= settle_q;
        seq_q  <= wait_q;
      end else if (seq_on) begin
        seq_k <= seq_k + 1'b1;
        if (seq_k >= total || !enable_q) begin
          seq_on <= 1'b0;
        end
      end
    end
  end

  // the tracker is current while the host stays enabled
  logic tracked;
  assign tracked = seq_on && enable_q && seq_k <= total;

  // ==========================================================================
  // Shift
  // ==========================================================================
  a_shift_after_shift_frame :
  assert property (past_valid && scan_shift |-> shift_frame_q);

  a_shift_one_cycle :
  assert property (scan_shift |=> !scan_shift || shift_frame_q);

  a_shift_with_scan_en :
  assert property (scan_shift |-> scan_en);

  a_disabled_quiet :
  assert property (!enable_q |-> !scan_en && !scan_shift && !capture_en);

  // ==========================================================================
  // Capture sequence
  // ==========================================================================
  a_scan_en_low_in_sequence :
  assert property (tracked && seq_k <= low_end |-> !scan_en);

  a_scan_en_high_after_wait :
  assert property (tracked && seq_k > low_end |-> scan_en);

  a_capture_in_place :
  assert property (tracked && seq_k == COUNT_W'(seq_s) + 1'b1 |-> capture_en);

  a_capture_only_in_place :
  assert property (capture_en |-> tracked && seq_k == COUNT_W'(seq_s) + 1'b1);

  a_capture_one_cycle :
  assert property (capture_en |=> !capture_en);

  a_capture_with_scan_en_low :
  assert property (capture_en |-> !scan_en);

  a_no_shift_in_sequence :
  assert property (tracked && seq_k < total |-> !scan_shift);

  // ==========================================================================
  // Counters
  // ==========================================================================
  // SH_SHIFTS and SH_FAIL_COUNT hold, step up by one or clear, and stay at
  // all-ones until a CLEAR. The wide sums keep a wrap from passing as a step.
  wire do_clear = reg_wr && reg_idx == AST_PSN_R_SH_CMD &&
      reg_wdata == (32'd1 << AST_PSN_SHCMD_CLEAR);

  a_counts_clear :
  assert property (do_clear |=> shifts_q == '0 && fail_count_q == '0);

  a_shifts_step :
  assert property (!do_clear |=> shifts_q == $past(
      shifts_q
  ) || {1'b0, shifts_q} == {1'b0, $past(
      shifts_q
  )} + 1'b1);

  a_shifts_saturate :
  assert property (shifts_q == SHIFTS_MAX && !do_clear |=> shifts_q == SHIFTS_MAX);

  a_fail_count_step :
  assert property (!do_clear |=> fail_count_q == $past(
      fail_count_q
  ) || {1'b0, fail_count_q} == {1'b0, $past(
      fail_count_q
  )} + 1'b1);

  a_fail_count_saturate :
  assert property (fail_count_q == FAIL_COUNT_MAX && !do_clear |=> fail_count_q == FAIL_COUNT_MAX);

endmodule

bind ast_psn_scan_host ast_psn_scan_host_chk #(
    .FAIL_COUNT_W(FAIL_COUNT_W)
) u_scan_host_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_wr          (reg_wr),
    .reg_idx         (reg_idx),
    .reg_wdata       (reg_wdata),
    .frame_end       (frame_end),
    .frame_capture   (frame_capture),
    .frame_last_shift(frame_last_shift),
    .enable_q        (enable_q),
    .settle_q        (settle_q),
    .wait_q          (wait_q),
    .scan_en         (scan_en),
    .scan_shift      (scan_shift),
    .capture_en      (capture_en),
    .shifts_q        (shifts_q),
    .fail_count_q    (fail_count_q)
);
