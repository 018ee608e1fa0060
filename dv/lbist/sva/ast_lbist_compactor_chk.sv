// ============================================================================
// ast_lbist_compactor_chk.sv : unload pipeline and compactor columns
// ============================================================================

module ast_lbist_compactor_chk (
    clk,
    rst_n,
    chain_so,
    sample,
    sample_valid,
    mask,
    ch_out,
    ch_out_valid
);

  `include "ast_lbist_defs.vh"

  parameter integer CH = AST_LBIST_MIN_CH;
  parameter integer K = 2;
  parameter [AST_LBIST_MAX_CH*AST_LBIST_MAX_K-1:0] COLS = 0;

  input logic clk;
  input logic rst_n;
  input logic [CH-1:0] chain_so;
  input logic sample;
  input logic sample_valid;
  input logic [CH-1:0] mask;
  input logic [K-1:0] ch_out;
  input logic ch_out_valid;

  default clocking cb @(posedge clk);
  endclocking

  // A simulation that starts with rst_n already low gives no reset edge, so
  // the checks wait for the first clock edge seen in reset.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  default disable iff (!rst_n || !reset_seen);

  // Checks that look back a cycle start one edge after the reset release,
  // because the attempt at the release edge sees inputs of the reset cycle.
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // ==========================================================================
  // Reference compaction
  // ==========================================================================
  function automatic logic [K-1:0] compact(logic [CH-1:0] so, logic [CH-1:0] off);
    logic [K-1:0] out;
    out = '0;
    for (int c = 0; c < CH; c++) if (so[c] && !off[c]) out = out ^ COLS[c*AST_LBIST_MAX_K+:K];
    return out;
  endfunction

  // Two edges back from the release the unit was in reset and took nothing.
  logic taken;
  logic live_2q;

  assign taken = sample && sample_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_2q <= 1'b0;
    else live_2q <= live_q;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The chain output register samples at the pulse edge, the compactor
  // output register two edges later.
  a_valid_two_after_sample :
  assert property (live_2q |-> ch_out_valid == $past(taken, 2));

  a_data :
  assert property (live_2q && $past(
      taken, 2
  ) && $past(
      mask, 2
  ) == $past(
      mask
  ) |-> ch_out == compact(
      $past(chain_so, 2), $past(mask, 2)
  ));

  a_hold :
  assert property (live_2q && !$past(taken, 2) |-> $stable(ch_out));

  a_known :
  assert property (!$isunknown({ch_out, ch_out_valid}));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_back_to_back :
  cover property (ch_out_valid ##1 ch_out_valid);

  c_sample_not_valid :
  cover property (sample && !sample_valid);

endmodule
