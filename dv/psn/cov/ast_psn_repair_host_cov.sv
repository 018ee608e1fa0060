// ============================================================================
// ast_psn_repair_host_cov.sv : repair host command and analysis cover points
// ============================================================================

module ast_psn_repair_host_cov #(
    parameter int ROWS  = 1,
    parameter int COLS  = 1,
    parameter int ROW_W = 1,
    parameter int IO_W  = 1,
    parameter int REP_W = 2
) (
    clk,
    rst_n,
    reg_rd,
    reg_idx,
    cmd_clear,
    cmd_transfer,
    cmd_load_clear,
    cmd_apply,
    cmd_bad,
    transfer_refused,
    write_bad,
    clean_ss,
    unrepairable_ss,
    rows_used_ss,
    ios_used_ss,
    rep_q
);

  `include "ast_psn_defs.vh"

  localparam int IO_BASE = ROWS * (1 + ROW_W);

  input logic clk;
  input logic rst_n;
  input logic reg_rd;
  input logic [AST_PSN_IDX_W-1:0] reg_idx;
  input logic cmd_clear;
  input logic cmd_transfer;
  input logic cmd_load_clear;
  input logic cmd_apply;
  input logic cmd_bad;
  input logic transfer_refused;
  input logic write_bad;
  input logic clean_ss;
  input logic unrepairable_ss;
  input logic [1:0] rows_used_ss;
  input logic [1:0] ios_used_ss;
  input logic [REP_W-1:0] rep_q;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Commands and refusals
  // ==========================================================================
  cov_rh_clear :
  cover property (disable iff (!rst_n) cmd_clear);

  cov_rh_transfer :
  cover property (disable iff (!rst_n) cmd_transfer && !transfer_refused);

  cov_rh_load_clear :
  cover property (disable iff (!rst_n) cmd_load_clear);

  cov_rh_apply :
  cover property (disable iff (!rst_n) cmd_apply);

  cov_rh_cmd_err :
  cover property (disable iff (!rst_n) cmd_bad);

  cov_rh_transfer_err :
  cover property (disable iff (!rst_n) transfer_refused);

  cov_rh_write_err :
  cover property (disable iff (!rst_n) write_bad);

  // ==========================================================================
  // Analysis outcomes, seen by a TRANSFER or a status read
  // ==========================================================================
  logic looked;
  logic [2:0] spares_in_use;
  logic [2:0] spares_used;

  assign looked = cmd_transfer || (reg_rd && reg_idx == AST_PSN_R_RH_STATUS);
  assign spares_used = 3'(rows_used_ss) + 3'(ios_used_ss);

  always_comb begin
    spares_in_use = '0;
    for (int row = 0; row < ROWS; row++) spares_in_use += 3'(rep_q[row*(1+ROW_W)]);
    for (int io = 0; io < COLS; io++) spares_in_use += 3'(rep_q[IO_BASE+io*(1+IO_W)]);
  end

  cov_rh_outcome_clean :
  cover property (disable iff (!rst_n) looked && clean_ss);

  cov_rh_outcome_rows :
  cover property (disable iff (!rst_n)
      looked && !unrepairable_ss && rows_used_ss != '0 && ios_used_ss == '0);

  cov_rh_outcome_ios :
  cover property (disable iff (!rst_n)
      looked && !unrepairable_ss && rows_used_ss == '0 && ios_used_ss != '0);

  cov_rh_outcome_both :
  cover property (disable iff (!rst_n)
      looked && !unrepairable_ss && rows_used_ss != '0 && ios_used_ss != '0);

  cov_rh_outcome_unrepairable :
  cover property (disable iff (!rst_n) looked && unrepairable_ss);

  // a repair added to the spares that the repair register already enables
  cov_rh_outcome_added :
  cover property (disable iff (!rst_n)
      looked && !unrepairable_ss && spares_in_use != '0 && spares_used > spares_in_use);

endmodule

bind ast_psn_repair_host ast_psn_repair_host_cov #(
    .ROWS (ROWS),
    .COLS (COLS),
    .ROW_W(ROW_W),
    .IO_W (IO_W),
    .REP_W(REP_W)
) u_repair_host_cov (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_rd          (reg_rd),
    .reg_idx         (reg_idx),
    .cmd_clear       (cmd_clear),
    .cmd_transfer    (cmd_transfer),
    .cmd_load_clear  (cmd_load_clear),
    .cmd_apply       (cmd_apply),
    .cmd_bad         (cmd_bad),
    .transfer_refused(transfer_refused),
    .write_bad       (write_bad),
    .clean_ss        (clean_ss),
    .unrepairable_ss (unrepairable_ss),
    .rows_used_ss    (rows_used_ss),
    .ios_used_ss     (ios_used_ss),
    .rep_q           (rep_q)
);
