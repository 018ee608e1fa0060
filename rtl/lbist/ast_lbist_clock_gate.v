// ============================================================================
// ast_lbist_clock_gate.v : latch-based clock gate wrapper
// ============================================================================

module ast_lbist_clock_gate (
    clk,
    en,
    gclk
);

  input wire clk;
  input wire en;
  output wire gclk;

`ifdef AST_LBIST_KIT_CLOCK_GATE

  // ==========================================================================
  // Kit cell
  // ==========================================================================
  sg13g2_lgcp_1 u_cell (
      .GCLK(gclk),
      .CLK (clk),
      .GATE(en)
  );

`else

  // ==========================================================================
  // Simulation model
  // ==========================================================================
  // The latch and the AND are written with a blocking assignment and a
  // continuous assignment, so the gated edge falls in the same time step as
  // the edge of clk, ahead of the nonblocking updates of that edge. Flops on
  // both clocks then sample the same values.
  reg en_latched;

  // verilator lint_off LATCH
  always @(*) begin
    if (!clk) begin
      en_latched = en;
    end
  end
  // verilator lint_on LATCH

  assign gclk = clk & en_latched;

`endif

endmodule
