// ============================================================================
// ast_lbist_capture_chk.sv : clock pulses and scan enable settling
// ============================================================================

module ast_lbist_capture_chk (
    clk,
    rst_n,
    set_s,
    set_p,
    test_mode,
    scan_en,
    core_clk_en
);

  `include "ast_lbist_defs.vh"

  // longest scan enable level that the counters track
  localparam int unsigned LEVEL_MAX = 1 << 20;

  input logic clk;
  input logic rst_n;
  input logic [AST_LBIST_S_W-1:0] set_s;
  input logic [AST_LBIST_P_W-1:0] set_p;
  input logic test_mode;
  input logic scan_en;
  input logic core_clk_en;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Pulses
  // ==========================================================================
  // The enable register is high in the cycle before the pulse edge, so a
  // sample of core_clk_en at edge t is a pulse at edge t, and the core sees
  // the scan_en sampled with it.
  logic shift;
  logic capture;

  assign shift   = core_clk_en & scan_en;
  assign capture = core_clk_en & ~scan_en;

  // ==========================================================================
  // Scan enable history
  // ==========================================================================
  logic scan_en_q;
  int unsigned level_q;
  int unsigned level;
  int unsigned hold_q;
  int unsigned captures_q;

  // cycles up to this one in which scan_en has had its present value
  assign level = (scan_en != scan_en_q) ? 1 : level_q + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en_q  <= 1'b0;
      level_q    <= LEVEL_MAX;
      hold_q     <= 0;
      captures_q <= 0;
    end else begin
      scan_en_q  <= scan_en;
      level_q    <= (level > LEVEL_MAX) ? LEVEL_MAX : level;
      hold_q     <= core_clk_en ? int'(set_s) : ((hold_q != 0) ? hold_q - 1 : 0);
      captures_q <= capture ? captures_q + 1 : 0;
    end
  end

  // ==========================================================================
  // Scan enable settling
  // ==========================================================================
  // No scan_en change edge lies within S edges of a pulse edge: the level
  // has held S cycles at the pulse and holds for S cycles after it.
  a_settled_before_pulse :
  assert property (core_clk_en |-> level >= set_s);

  a_settled_after_pulse :
  assert property (hold_q != 0 |-> $stable(scan_en));

  // ==========================================================================
  // Capture sequences
  // ==========================================================================
  a_capture_not_above_p :
  assert property (capture |-> captures_q < set_p);

  a_capture_sequence_of_p :
  assert property (!capture && captures_q != 0 |-> captures_q == int'(set_p));

  // ==========================================================================
  // Test mode
  // ==========================================================================
  a_pulse_in_test_mode :
  assert property (core_clk_en |-> test_mode);

  a_scan_en_in_test_mode :
  assert property (scan_en |-> test_mode);

  a_known :
  assert property (!$isunknown({test_mode, scan_en, core_clk_en}));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_capture_then_gap :
  cover property (capture ##1 !core_clk_en);

  c_shift :
  cover property (shift);

  c_capture_of_four :
  cover property (capture && captures_q == 3);

endmodule
