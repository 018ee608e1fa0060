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

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Reference compaction
  // ==========================================================================
  function automatic logic [K-1:0] compact(logic [CH-1:0] so, logic [CH-1:0] off);
    logic [K-1:0] out;
    out = '0;
    for (int c = 0; c < CH; c++) if (so[c] && !off[c]) out = out ^ COLS[c*AST_LBIST_MAX_K+:K];
    return out;
  endfunction

  // ==========================================================================
  // Samples two cycles back
  // ==========================================================================
  // Two edges back from the release the unit was in reset and took nothing.
  logic taken;
  logic live_2q;
  logic taken_q;
  logic taken_2q;
  logic [CH-1:0] so_q;
  logic [CH-1:0] so_2q;
  logic [CH-1:0] mask_q;
  logic [CH-1:0] mask_2q;
  logic [K-1:0] ch_out_q;
  logic mask_held;
  logic known_in;

  assign taken = sample && sample_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_2q  <= 1'b0;
      taken_q  <= 1'b0;
      taken_2q <= 1'b0;
    end else begin
      live_2q  <= live_q;
      taken_q  <= taken;
      taken_2q <= taken_q;
    end
  end

  always_ff @(posedge clk) begin
    so_q     <= chain_so;
    so_2q    <= so_q;
    mask_q   <= mask;
    mask_2q  <= mask_q;
    ch_out_q <= ch_out;
  end

  // An X on a masked chain never reaches the output. An X on an unmasked
  // chain does, and the four-state tests send one on purpose.
  assign mask_held = mask_2q == mask_q;
  assign known_in  = !$isunknown(so_2q & ~mask_2q);

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The chain output register samples at the pulse edge, the compactor
  // output register two edges later.
  a_valid_two_after_sample :
  assert property (live_2q |-> ch_out_valid == taken_2q);

  a_data :
  assert property (live_2q && taken_2q && mask_held && known_in |-> ch_out == compact(
      so_2q, mask_2q
  ));

  a_hold :
  assert property (live_2q && !taken_2q |-> ch_out === ch_out_q);

  a_known :
  assert property (!$isunknown(
      ch_out_valid
  ) && (!(live_2q && taken_2q && known_in) || !$isunknown(
      ch_out
  )));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_back_to_back :
  cover property (ch_out_valid ##1 ch_out_valid);

  c_sample_not_valid :
  cover property (sample && !sample_valid);

endmodule
