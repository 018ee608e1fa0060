// ============================================================================
// ast_lbist_phase_shift.v : phase shifter and chain input register
// ============================================================================

module ast_lbist_phase_shift (
    clk,
    rst_n,
    state_next,
    load,
    chain_si
);

  `include "ast_lbist_defs.vh"

  parameter integer CH = AST_LBIST_MIN_CH;
  parameter [AST_LBIST_MAX_CH*AST_LBIST_PS_TAPS*AST_LBIST_TAP_W-1:0] PS =
      {AST_LBIST_MAX_CH * AST_LBIST_PS_TAPS * AST_LBIST_TAP_W{1'b0}};

  localparam integer RING_W = AST_LBIST_RING_W;
  localparam integer TAPS = AST_LBIST_PS_TAPS;
  localparam integer TAP_W = AST_LBIST_TAP_W;

  input wire clk;
  input wire rst_n;
  input wire [RING_W-1:0] state_next;
  input wire load;
  output wire [CH-1:0] chain_si;

  // ==========================================================================
  // Phase shifter
  // ==========================================================================
  wire [CH-1:0] chain_next;

  genvar chain;
  genvar tap;
  generate
    for (chain = 0; chain < CH; chain = chain + 1) begin : g_chain
      wire [TAPS-1:0] tap_bits;

      for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
        localparam [TAP_W-1:0] STAGE = PS[(chain*TAPS+tap)*TAP_W+:TAP_W];
        assign tap_bits[tap] = state_next[STAGE];
      end

      assign chain_next[chain] = ^tap_bits;
    end
  endgenerate

  // ==========================================================================
  // Chain input register
  // ==========================================================================
  reg [CH-1:0] chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= {CH{1'b0}};
    end else if (load) begin
      chain_q <= chain_next;
    end
  end

  assign chain_si = chain_q;

endmodule
