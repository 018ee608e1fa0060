// ============================================================================
// fv_lbist_ctrl_loads.sv : formal harness, loads, captures and run end
// ============================================================================

module fv_lbist_ctrl_loads (
    input wire        clk,
    input wire        rst_n,
    input wire        run_go,
    input wire        run_mode,
    input wire        abort_req,
    input wire [23:0] set_n,
    input wire [12:0] set_l,
    input wire [ 4:0] set_d,
    input wire [ 3:0] set_i,
    input wire [ 3:0] set_s,
    input wire [ 2:0] set_p,
    input wire        ch_word_valid
);

  `include "ast_lbist_defs.vh"

  // small settings
  localparam integer N_MAX = 3;
  localparam integer L_MAX = 4;
  localparam integer D_MAX = 3;
  localparam integer I_MAX = 3;
  localparam integer S_MAX = 3;
  localparam integer AGE_W = 8;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  `include "fv_lbist_ctrl_env.svh"

  // ==========================================================================
  // Pulses, loads and ages
  // ==========================================================================
  // Settings and ages are 8 bits wide, enough for these ranges.
  wire [7:0] n = set_n[7:0];
  wire [7:0] l = set_l[7:0];
  wire [7:0] d = {3'd0, set_d};
  wire [7:0] s = {4'd0, set_s};
  wire [7:0] p = {5'd0, set_p};
  reg [7:0] run_cycles;

  // edges from run_go to run_end, two less than the run length from a
  always @(posedge clk) if (run_go) run_cycles <= (n + 1) * (l - 1) * d + n * (4 * s + p - 1) + 4 * s + 1;

  wire shift = core_clk_en & scan_en;
  wire capture = core_clk_en & ~scan_en;

  reg scan_en_q;
  reg [AGE_W-1:0] shifts_q;
  reg [3:0] loads_full_q;
  reg [3:0] loads_started_q;
  reg last_seen_q;
  reg pulse_seen_q;
  reg aborted_q;
  reg cut_q;
  reg captures_due_q;
  reg [AGE_W-1:0] since_go_q;
  reg [AGE_W-1:0] since_last_q;
  reg [AGE_W-1:0] since_shift_q;
  reg [AGE_W-1:0] since_pulse_q;
  reg [AGE_W-1:0] since_abort_q;

  wire last_shift = shift && (shifts_q == l - 1);
  wire rise = run_q && scan_en && !scan_en_q;
  wire [3:0] loads_full_now = loads_full_q + {3'd0, last_shift};
  wire first_abort = abort_req && (run_go || (run_q && !aborted_q));

  wire [AGE_W-1:0] since_go = run_go ? 0 : ((since_go_q == AGE_MAX) ? AGE_MAX : since_go_q + 1);
  wire [AGE_W-1:0] since_last = last_shift ? 0 :
      ((since_last_q == AGE_MAX) ? AGE_MAX : since_last_q + 1);
  wire [AGE_W-1:0] since_shift = shift ? 0 :
      ((since_shift_q == AGE_MAX) ? AGE_MAX : since_shift_q + 1);
  wire [AGE_W-1:0] since_pulse = core_clk_en ? 0 :
      ((since_pulse_q == AGE_MAX) ? AGE_MAX : since_pulse_q + 1);
  wire [AGE_W-1:0] since_abort = first_abort ? 0 :
      ((since_abort_q == AGE_MAX) ? AGE_MAX : since_abort_q + 1);
  wire [AGE_W-1:0] after_load = (since_last_q == AGE_MAX) ? AGE_MAX : since_last_q + 1;

  wire cut_now = {4'd0, loads_full_now} < n + 1;
  wire captures_due_now = (last_seen_q || last_shift) && ({4'd0, loads_full_now} <= n)
      && (since_last < 2 * s + p);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
        shifts_q        <= 0;
        loads_full_q    <= 0;
        loads_started_q <= 0;
        last_seen_q     <= 1'b0;
        pulse_seen_q    <= 1'b0;
        aborted_q       <= abort_req;
        cut_q           <= abort_req;
        captures_due_q  <= 1'b0;
      end else begin
        shifts_q        <= scan_en ? shifts_q + {7'd0, shift} : 0;
        loads_full_q    <= loads_full_now;
        loads_started_q <= loads_started_q + {3'd0, rise};
        if (last_shift) last_seen_q <= 1'b1;
        if (core_clk_en) pulse_seen_q <= 1'b1;
        if (first_abort) begin
          aborted_q      <= 1'b1;
          cut_q          <= cut_now;
          captures_due_q <= captures_due_now;
        end
      end
    end
  end

  // ==========================================================================
  // Abort exit
  // ==========================================================================
  // x = max(b + 1, lp + S), counted from b + 1, with lp = b + 1 when the run
  // had no pulse
  wire [AGE_W:0] abort_age = {1'b0, since_abort};
  wire [AGE_W:0] pulse_age = (pulse_seen_q || core_clk_en) ? {1'b0, since_pulse} : abort_age;
  wire [AGE_W:0] exit_age = (abort_age + {1'b0, s} > pulse_age) ?
      abort_age + {1'b0, s} - pulse_age : 0;

  // ==========================================================================
  // Properties
  // ==========================================================================
  wire self_test = run_q && !mode_q;
  wire compress = run_q && mode_q;
  wire in_load = shifts_q != 0 && shifts_q < l;
  wire unloaded = run_q && last_seen_q;
  wire more_loads = {4'd0, loads_full_q} <= n;
  wire [7:0] age = after_load;
  wire [7:0] go_age = since_go;
  wire [7:0] gap = since_shift_q + 1;

  always @(posedge clk) begin
    if (started && rst_n) begin
      // run frame
      assert (test_mode == (run_q && !run_end));
      if (run_end) assert (run_q);
      if (core_clk_en) assert (run_q && !run_end);

      // entry
      if (run_q && go_age <= s) assert (!scan_en);
      if (run_q && !aborted_q && go_age == s + 1) assert (scan_en);
      if (run_q && go_age < 2 * s) assert (!core_clk_en);
      if (self_test && !aborted_q && go_age == 2 * s) assert (shift);

      // L shifts per load, one every D cycles in self-test mode
      if (shift) assert (shifts_q < l);
      if (run_q && !aborted_q && !scan_en && scan_en_q) assert (shifts_q == l);
      if (in_load) assert (!capture);
      if (self_test && !aborted_q && in_load && gap < d) assert (!core_clk_en);
      if (self_test && !aborted_q && in_load && gap == d) assert (shift);

      // N + 1 loads
      if (run_end && !cut_q) begin
        assert ({4'd0, loads_full_q} == n + 1);
        assert ({4'd0, loads_started_q} == n + 1);
      end

      // after the last shift of a load
      if (unloaded && age <= s) assert (scan_en);
      if (unloaded && age == s + 1) assert (!scan_en);
      if (unloaded && more_loads && age < 2 * s) assert (!core_clk_en);
      if (unloaded && more_loads && age >= 2 * s && age < 2 * s + p) assert (capture);
      if (unloaded && more_loads && !aborted_q && age > s && age < 3 * s + p) assert (!scan_en);
      if (unloaded && more_loads && !aborted_q && age == 3 * s + p) assert (scan_en);
      if (unloaded && more_loads && age >= 2 * s + p && age < 4 * s + p - 1)
        assert (!core_clk_en);
      if (unloaded && more_loads && self_test && !aborted_q && age == 4 * s + p - 1)
        assert (shift);
      if (unloaded && !more_loads) begin
        assert (!core_clk_en);
        assert (run_end == (age == 2 * s + 1));
      end

      // run length of a self-test run
      if (self_test && !cut_q) assert (run_end == (go_age == run_cycles));

      // abort
      if (run_q && aborted_q) assert (!shift);
      if (run_q && (aborted_q || abort_req)) assert (!prpg_step);
      if (run_q && aborted_q && capture) assert (captures_due_q);
      if (run_q && cut_q && abort_age > exit_age) assert (!scan_en);
      if (run_q && cut_q) assert (run_end == (abort_age == exit_age + {1'b0, s} + 1));

      // ring generator, chain input register, unload and MISR controls
      assert (prpg_seed == (run_go && !run_mode));
      assert (prpg_clear == ((run_go && run_mode) || (compress && last_shift)));
      assert (misr_clear == run_go);
      if (chain_load) assert (prpg_step);
      if (self_test && prpg_step) assert (chain_load);
      if (prpg_step) assert (run_q && !run_end);
      assert (unload_sample == shift);
      if (unload_sample) assert (unload_valid == (loads_started_q + {3'd0, rise} >= 2));

      // PATTERN
      if (rise) assert (pattern == {21'd0, loads_started_q} + 1);
    end
  end

  // one-cycle-later checks
  reg chain_load_q;
  reg run_go_q;
  reg [AST_LBIST_LOAD_W-1:0] pattern_q;
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_load_q <= 1'b0;
      run_go_q     <= 1'b0;
      pattern_q    <= 0;
      live_q       <= 1'b0;
    end else begin
      chain_load_q <= chain_load;
      run_go_q     <= run_go;
      pattern_q    <= pattern;
      live_q       <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && live_q) begin
      assert (shift == chain_load_q);
      if (run_go_q) assert (pattern == 1);
      if (!rise && !run_go_q) assert (pattern == pattern_q);
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (self_test && !aborted_q && run_end && n == 2 && p == 2);
      cover (compress && !aborted_q && run_end);
      cover (run_q && cut_q && run_end && pulse_seen_q);
      cover (run_q && aborted_q && captures_due_q && capture);
    end
  end

endmodule
