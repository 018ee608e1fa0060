// ============================================================================
// ast_lbist_load_chk.sv : loads, capture timing and run end of the control
// ============================================================================

module ast_lbist_load_chk (
    clk,
    rst_n,
    run_go,
    run_mode,
    abort_req,
    set_n,
    set_l,
    set_d,
    set_s,
    set_p,
    test_mode,
    scan_en,
    core_clk_en,
    prpg_seed,
    prpg_clear,
    prpg_step,
    chain_load,
    unload_sample,
    unload_valid,
    misr_clear,
    run_end,
    pattern
);

  `include "ast_lbist_defs.vh"

  localparam longint AGE_MAX = 64'h0000_4000_0000_0000;

  input logic clk;
  input logic rst_n;
  input logic run_go;
  input logic run_mode;
  input logic abort_req;
  input logic [AST_LBIST_N_W-1:0] set_n;
  input logic [AST_LBIST_L_W-1:0] set_l;
  input logic [AST_LBIST_D_W-1:0] set_d;
  input logic [AST_LBIST_S_W-1:0] set_s;
  input logic [AST_LBIST_P_W-1:0] set_p;
  input logic test_mode;
  input logic scan_en;
  input logic core_clk_en;
  input logic prpg_seed;
  input logic prpg_clear;
  input logic prpg_step;
  input logic chain_load;
  input logic unload_sample;
  input logic unload_valid;
  input logic misr_clear;
  input logic run_end;
  input logic [AST_LBIST_LOAD_W-1:0] pattern;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  function automatic longint older(longint age);
    return (age >= AGE_MAX) ? AGE_MAX : age + 1;
  endfunction

  // ==========================================================================
  // Settings
  // ==========================================================================
  longint n;
  longint l;
  longint d;
  longint s;
  longint p;
  longint run_cycles;

  always_comb begin
    n = longint'(set_n);
    l = longint'(set_l);
    d = longint'(set_d);
    s = longint'(set_s);
    p = longint'(set_p);
  end

  // edges from run_go to run_end, two less than the run length from a
  assign run_cycles = (n + 1) * (l - 1) * d + n * (4 * s + p - 1) + 4 * s + 1;

  // ==========================================================================
  // Pulses and loads
  // ==========================================================================
  logic   shift;
  logic   capture;
  logic   last_shift;
  logic   rise;

  logic   run_q;
  logic   mode_q;
  logic   scan_en_q;
  longint shifts_q;
  longint loads_full_q;
  longint loads_started_q;
  logic   last_seen_q;
  logic   pulse_seen_q;

  assign shift      = core_clk_en & scan_en;
  assign capture    = core_clk_en & ~scan_en;
  assign last_shift = shift && (shifts_q == l - 1);
  assign rise       = run_q && scan_en && !scan_en_q;

  // ==========================================================================
  // Ages
  // ==========================================================================
  // Each age is the number of edges from its last event to this sample.
  longint since_go_q;
  longint since_last_q;
  longint since_shift_q;
  longint since_pulse_q;
  longint since_abort_q;
  longint since_go;
  longint since_last;
  longint since_shift;
  longint since_pulse;
  longint since_abort;
  longint after_load;

  // ==========================================================================
  // Abort
  // ==========================================================================
  // A cut abort comes before load N + 1's last shift is enabled and moves
  // the end. A load that was complete at the abort still gets its captures.
  logic   aborted_q;
  logic   cut_q;
  logic   captures_due_q;
  logic   first_abort;
  logic   cut_now;
  logic   captures_due_now;

  assign first_abort = abort_req && (run_go || (run_q && !aborted_q));
  assign cut_now = (loads_full_q + longint'(last_shift)) < n + 1;
  assign captures_due_now = (last_seen_q || last_shift) && (loads_full_q + longint'(last_shift) <= n)
      && (since_last < 2 * s + p);

  assign since_go = run_go ? 0 : older(since_go_q);
  assign since_last = last_shift ? 0 : older(since_last_q);
  assign since_shift = shift ? 0 : older(since_shift_q);
  assign since_pulse = core_clk_en ? 0 : older(since_pulse_q);
  assign since_abort = first_abort ? 0 : older(since_abort_q);
  assign after_load = older(since_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      mode_q          <= 1'b0;
      scan_en_q       <= 1'b0;
      shifts_q        <= 0;
      loads_full_q    <= 0;
      loads_started_q <= 0;
      last_seen_q     <= 1'b0;
      pulse_seen_q    <= 1'b0;
      aborted_q       <= 1'b0;
      cut_q           <= 1'b0;
      captures_due_q  <= 1'b0;
      since_go_q      <= AGE_MAX;
      since_last_q    <= AGE_MAX;
      since_shift_q   <= AGE_MAX;
      since_pulse_q   <= AGE_MAX;
      since_abort_q   <= AGE_MAX;
    end else begin
      scan_en_q     <= scan_en;
      since_go_q    <= since_go;
      since_last_q  <= since_last;
      since_shift_q <= since_shift;
      since_pulse_q <= since_pulse;
      since_abort_q <= since_abort;

      if (run_go) begin
        run_q           <= 1'b1;
        mode_q          <= run_mode;
        shifts_q        <= 0;
        loads_full_q    <= 0;
        loads_started_q <= 0;
        last_seen_q     <= 1'b0;
        pulse_seen_q    <= 1'b0;
      end else begin
        if (run_end) run_q <= 1'b0;
        shifts_q        <= scan_en ? shifts_q + longint'(shift) : 0;
        loads_full_q    <= loads_full_q + longint'(last_shift);
        loads_started_q <= loads_started_q + longint'(rise);
        if (last_shift) last_seen_q <= 1'b1;
        if (core_clk_en) pulse_seen_q <= 1'b1;
      end

      if (run_go) begin
        aborted_q      <= abort_req;
        cut_q          <= abort_req;
        captures_due_q <= 1'b0;
      end else if (first_abort) begin
        aborted_q      <= 1'b1;
        cut_q          <= cut_now;
        captures_due_q <= captures_due_now;
      end
    end
  end

  // ==========================================================================
  // Run frame
  // ==========================================================================
  logic self_test;
  logic compress;

  assign self_test = run_q && !mode_q;
  assign compress  = run_q && mode_q;

  a_go_when_idle :
  assert property (run_go |-> !run_q);

  a_end_in_run :
  assert property (run_end |-> run_q);

  a_test_mode_in_run :
  assert property (test_mode == (run_q && !run_end));

  a_pulse_in_run :
  assert property (core_clk_en |-> run_q && !run_end);

  // ==========================================================================
  // Entry
  // ==========================================================================
  a_entry_scan_en_low :
  assert property (run_q && since_go <= s |-> !scan_en);

  a_entry_scan_en_rise :
  assert property (run_q && !aborted_q && since_go == s + 1 |-> scan_en);

  a_entry_no_pulse :
  assert property (run_q && since_go < 2 * s |-> !core_clk_en);

  a_entry_first_shift :
  assert property (self_test && !aborted_q && since_go == 2 * s |-> shift);

  // ==========================================================================
  // Shifts of a load
  // ==========================================================================
  a_shift_count :
  assert property (shift |-> shifts_q < l);

  a_load_complete :
  assert property (run_q && !aborted_q && !scan_en && scan_en_q |-> shifts_q == l);

  a_no_capture_in_load :
  assert property (shifts_q != 0 && shifts_q < l |-> !capture);

  a_shift_gap_idle :
  assert property (self_test && !aborted_q && shifts_q != 0 && shifts_q < l
      && since_shift_q + 1 < d |-> !core_clk_en);

  a_shift_every_d :
  assert property (self_test && !aborted_q && shifts_q != 0 && shifts_q < l
      && since_shift_q + 1 == d |-> shift);

  a_load_count :
  assert property (run_end && !cut_q |-> loads_full_q == n + 1 && loads_started_q == n + 1);

  // ==========================================================================
  // After the last shift of load k
  // ==========================================================================
  logic unloaded;
  logic more_loads;

  assign unloaded   = run_q && last_seen_q;
  assign more_loads = loads_full_q <= n;

  a_unload_scan_en_high :
  assert property (unloaded && after_load <= s |-> scan_en);

  a_unload_scan_en_fall :
  assert property (unloaded && after_load == s + 1 |-> !scan_en);

  a_capture_gap :
  assert property (unloaded && more_loads && after_load < 2 * s |-> !core_clk_en);

  a_capture_pulses :
  assert property (unloaded && more_loads && after_load >= 2 * s && after_load < 2 * s + p
      |-> capture);

  a_capture_scan_en_low :
  assert property (unloaded && more_loads && !aborted_q && after_load > s
      && after_load < 3 * s + p |-> !scan_en);

  a_reload_scan_en_rise :
  assert property (unloaded && more_loads && !aborted_q && after_load == 3 * s + p |-> scan_en);

  a_reload_gap :
  assert property (unloaded && more_loads && after_load >= 2 * s + p
      && after_load < 4 * s + p - 1 |-> !core_clk_en);

  a_reload_first_shift :
  assert property (unloaded && more_loads && self_test && !aborted_q
      && after_load == 4 * s + p - 1 |-> shift);

  a_end_no_pulse :
  assert property (unloaded && !more_loads |-> !core_clk_en);

  a_end_edge :
  assert property (unloaded && !more_loads |-> run_end == (after_load == 2 * s + 1));

  // ==========================================================================
  // Run length
  // ==========================================================================
  a_run_length :
  assert property (self_test && !cut_q |-> run_end == (since_go == run_cycles));

  // ==========================================================================
  // Abort
  // ==========================================================================
  // The exit edge x is max(b + 1, lp + S), counted here from b + 1, with lp
  // taken as b + 1 when the run had no pulse.
  longint abort_age;
  longint pulse_age;
  longint exit_age;

  assign abort_age = since_abort;
  assign pulse_age = (pulse_seen_q || core_clk_en) ? since_pulse : abort_age;
  assign exit_age  = (abort_age - pulse_age + s > 0) ? abort_age - pulse_age + s : 0;

  a_abort_no_shift :
  assert property (run_q && aborted_q |-> !shift);

  a_abort_no_step :
  assert property (run_q && (aborted_q || abort_req) |-> !prpg_step);

  a_abort_capture_due :
  assert property (run_q && aborted_q && capture |-> captures_due_q);

  a_abort_scan_en_low :
  assert property (run_q && cut_q && abort_age > exit_age |-> !scan_en);

  a_abort_end :
  assert property (run_q && cut_q |-> run_end == (abort_age == exit_age + s + 1));

  // ==========================================================================
  // Ring generator, chain input register, unload and MISR controls
  // ==========================================================================
  a_prpg_seed :
  assert property (prpg_seed == (run_go && !run_mode));

  a_prpg_clear :
  assert property (prpg_clear == ((run_go && run_mode) || (compress && last_shift)));

  a_misr_clear :
  assert property (misr_clear == run_go);

  a_chain_load_steps :
  assert property (chain_load |-> prpg_step);

  a_chain_load_shift :
  assert property (chain_load |=> shift);

  a_shift_loaded :
  assert property (shift |-> $past(chain_load));

  a_self_test_step_shifts :
  assert property (self_test && prpg_step |-> chain_load);

  a_step_in_run :
  assert property (prpg_step |-> run_q && !run_end);

  a_unload_sample :
  assert property (unload_sample == shift);

  a_unload_valid :
  assert property (unload_sample |-> unload_valid == (loads_started_q + longint'(rise) >= 2));

  // ==========================================================================
  // PATTERN
  // ==========================================================================
  a_pattern_start :
  assert property (run_go |=> pattern == 1);

  a_pattern_step :
  assert property (rise |-> longint'(pattern) == loads_started_q + 1);

  a_pattern_hold :
  assert property (!rise && !$past(run_go) |-> $stable(pattern));

  a_known :
  assert property (!$isunknown(
      {
        test_mode,
        scan_en,
        core_clk_en,
        prpg_seed,
        prpg_clear,
        prpg_step,
        chain_load,
        unload_sample,
        unload_valid,
        misr_clear,
        run_end,
        pattern
      }
  ));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_self_test_end :
  cover property (self_test && !aborted_q && run_end);

  c_compression_end :
  cover property (compress && !aborted_q && run_end);

  c_abort_in_load :
  cover property (run_q && first_abort && shifts_q != 0);

  c_abort_in_capture :
  cover property (run_q && aborted_q && captures_due_q && capture);

endmodule
