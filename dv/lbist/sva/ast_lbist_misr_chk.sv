// ============================================================================
// ast_lbist_misr_chk.sv : MISR updates against the polynomial
// ============================================================================

module ast_lbist_misr_chk (
    clk,
    rst_n,
    clear,
    enable,
    in_valid,
    in_data,
    golden,
    state,
    match
);

  `include "ast_lbist_defs.vh"

  parameter integer K = 2;
  parameter [AST_LBIST_MISR_W-1:0] MISR_POLY = 1;
  parameter [AST_LBIST_MAX_K*AST_LBIST_MISR_W-1:0] MISR_IN = 0;

  input logic clk;
  input logic rst_n;
  input logic clear;
  input logic enable;
  input logic in_valid;
  input logic [K-1:0] in_data;
  input logic [AST_LBIST_MISR_W-1:0] golden;
  input logic [AST_LBIST_MISR_W-1:0] state;
  input logic match;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Reference update
  // ==========================================================================
  function automatic logic [AST_LBIST_MISR_W-1:0] misr_next(logic [AST_LBIST_MISR_W-1:0] m,
                                                            logic [K-1:0] y);
    logic [AST_LBIST_MISR_W-1:0] next;
    next[0] = m[AST_LBIST_MISR_W-1];
    for (int i = 1; i < AST_LBIST_MISR_W; i++)
    next[i] = m[i-1] ^ (MISR_POLY[i] & m[AST_LBIST_MISR_W-1]);
    for (int k = 0; k < K; k++)
    if (y[k]) next = next ^ MISR_IN[k*AST_LBIST_MISR_W+:AST_LBIST_MISR_W];
    return next;
  endfunction

  logic take;
  logic take_q;
  logic clear_q;
  logic known_q;
  logic poisoned_q;
  logic [AST_LBIST_MISR_W-1:0] expected_q;
  logic [AST_LBIST_MISR_W-1:0] state_q;

  assign take = in_valid && enable && !clear;

  // An X taken from an unmasked chain stays in the state until a clear, and
  // the four-state tests send one on purpose.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q     <= 1'b0;
      clear_q    <= 1'b0;
      known_q    <= 1'b0;
      poisoned_q <= 1'b0;
    end else begin
      take_q  <= take;
      clear_q <= clear;
      known_q <= !$isunknown({state, in_data});
      if (clear) poisoned_q <= 1'b0;
      else if (take && $isunknown({state, in_data})) poisoned_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    expected_q <= misr_next(state, in_data);
    state_q    <= state;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_clear :
  assert property (live_q && clear_q |-> state == '0);

  a_update :
  assert property (live_q && take_q && known_q |-> state == expected_q);

  a_hold :
  assert property (live_q && !clear_q && !take_q |-> state === state_q);

  a_match :
  assert property (!$isunknown({state, golden}) |-> match == (state == golden));

  a_known :
  assert property (!poisoned_q |-> !$isunknown({state, match}));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_two_updates :
  cover property (take ##1 take);

  c_match_after_update :
  cover property (take ##1 match);

endmodule
