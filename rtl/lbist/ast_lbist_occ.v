// ============================================================================
// ast_lbist_occ.v : core clock controller
// ============================================================================

module ast_lbist_occ (
    clk,
    test_mode,
    test_clk_en,
    func_clk_en,
    core_clk
);

  input wire clk;
  input wire test_mode;
  input wire test_clk_en;
  input wire func_clk_en;
  output wire core_clk;

  // ==========================================================================
  // Enable select and gate
  // ==========================================================================
  wire clock_enable;

  assign clock_enable = test_mode ? test_clk_en : func_clk_en;

  ast_lbist_clock_gate u_clock_gate (
      .clk (clk),
      .en  (clock_enable),
      .gclk(core_clk)
  );

endmodule
