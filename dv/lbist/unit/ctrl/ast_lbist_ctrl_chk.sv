// ============================================================================
// ast_lbist_ctrl_chk.sv : run control pin and strobe assertions
// ============================================================================

module ast_lbist_ctrl_chk (
    clk,
    rst_n,
    run_go,
    phase_q,
    set_s,
    test_mode,
    scan_en,
    core_clk_en,
    prpg_step,
    chain_load,
    unload_sample,
    unload_valid,
    run_end,
    overrun
);

  `include "ast_lbist_defs.vh"

  localparam logic [1:0] PHASE_IDLE = 2'd0;

  input logic clk;
  input logic rst_n;
  input logic run_go;
  input logic [1:0] phase_q;
  input logic [AST_LBIST_S_W-1:0] set_s;
  input logic test_mode;
  input logic scan_en;
  input logic core_clk_en;
  input logic prpg_step;
  input logic chain_load;
  input logic unload_sample;
  input logic unload_valid;
  input logic run_end;
  input logic overrun;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Start handshake
  // ==========================================================================
  a_go_when_idle :
  assert property (run_go |-> phase_q == PHASE_IDLE)
  else $error("run_go while a run is active");

  a_end_once :
  assert property (run_end |=> !run_end)
  else $error("run_end high for two cycles");

  a_end_leaves :
  assert property (run_end |=> !test_mode && !scan_en && !core_clk_en)
  else $error("pins still active after the done edge");

  // ==========================================================================
  // Pins
  // ==========================================================================
  a_pulse_in_test :
  assert property (core_clk_en |-> test_mode)
  else $error("core clock enable outside test mode");

  a_scan_in_test :
  assert property (scan_en |-> test_mode)
  else $error("scan_en outside test mode");

  // ==========================================================================
  // Shift strobes
  // ==========================================================================
  a_load_steps :
  assert property (chain_load |-> prpg_step)
  else $error("chain load without a ring step");

  a_load_shifts :
  assert property (chain_load |=> core_clk_en && scan_en && unload_sample)
  else $error("chain load not followed by a shift");

  a_sample_after_load :
  assert property (unload_sample |-> $past(chain_load))
  else $error("unload sample without a shift enable");

  a_valid_with_sample :
  assert property (unload_valid |-> unload_sample)
  else $error("unload valid without a sample");

  a_overrun_not_taken :
  assert property (overrun |-> !prpg_step)
  else $error("a dropped word stepped the ring");

  // ==========================================================================
  // scan_en settling
  // ==========================================================================
  // Edges are counted here, so that a change and a pulse can be compared in
  // either order. A pulse edge is the edge after core_clk_en is set.
  int unsigned edge_count;
  int unsigned last_pulse;
  int unsigned last_change;
  logic pulse_seen;
  logic change_seen;
  logic scan_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_count  <= 0;
      last_pulse  <= 0;
      last_change <= 0;
      pulse_seen  <= 1'b0;
      change_seen <= 1'b0;
      scan_prev   <= 1'b0;
    end else begin
      edge_count <= edge_count + 1;
      scan_prev  <= scan_en;
      if (core_clk_en) begin
        last_pulse <= edge_count + 1;
        pulse_seen <= 1'b1;
      end
      if (scan_en != scan_prev) begin
        last_change <= edge_count;
        change_seen <= 1'b1;
      end
    end
  end

  // In the cycle after edge u, edge_count is u and scan_prev holds scan_en
  // from before u, so a change at u is seen in that cycle.
  logic scan_changed;
  int unsigned change_edge;

  assign scan_changed = (scan_en != scan_prev);
  assign change_edge  = scan_changed ? edge_count : last_change;

  a_change_after_pulse :
  assert property (scan_changed && pulse_seen |-> edge_count - last_pulse >= set_s)
  else $error("scan_en changed %0d edges after a pulse", edge_count - last_pulse);

  a_pulse_after_change :
  assert property (core_clk_en && (change_seen || scan_changed) |->
      edge_count + 1 - change_edge >= set_s)
  else $error("pulse %0d edges after a scan_en change", edge_count + 1 - change_edge);

endmodule
