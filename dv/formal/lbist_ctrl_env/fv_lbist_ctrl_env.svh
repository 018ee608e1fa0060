// ============================================================================
// fv_lbist_ctrl_env.svh : control unit and its register-side assumptions
// ============================================================================
// Included in the body of each control proof harness, after its small
// setting limits.

  wire test_mode;
  wire scan_en;
  wire core_clk_en;
  wire prpg_seed;
  wire prpg_clear;
  wire prpg_step;
  wire chain_load;
  wire unload_sample;
  wire unload_valid;
  wire misr_clear;
  wire run_end;
  wire overrun;
  wire [AST_LBIST_LOAD_W-1:0] pattern;

  ast_lbist_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_go       (run_go),
      .run_mode     (run_mode),
      .abort_req    (abort_req),
      .set_n        (set_n),
      .set_l        (set_l),
      .set_d        (set_d),
      .set_i        (set_i),
      .set_s        (set_s),
      .set_p        (set_p),
      .ch_word_valid(ch_word_valid),
      .test_mode    (test_mode),
      .scan_en      (scan_en),
      .core_clk_en  (core_clk_en),
      .prpg_seed    (prpg_seed),
      .prpg_clear   (prpg_clear),
      .prpg_step    (prpg_step),
      .chain_load   (chain_load),
      .unload_sample(unload_sample),
      .unload_valid (unload_valid),
      .misr_clear   (misr_clear),
      .run_end      (run_end),
      .overrun      (overrun),
      .pattern      (pattern)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The unit starts in reset. Later resets are free.
  reg started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // ==========================================================================
  // Register unit side
  // ==========================================================================
  // run_go comes only when no run is busy, at least three edges after the
  // last run_end, with settings that pass the check, held to the run's end.
  // ABORT is free in every cycle.
  reg run_q;
  reg mode_q;
  reg [1:0] end_age_q;
  reg [23:0] held_n;
  reg [12:0] held_l;
  reg [4:0] held_d;
  reg [3:0] held_i;
  reg [3:0] held_s;
  reg [2:0] held_p;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= 1'b0;
      mode_q    <= 1'b0;
      end_age_q <= 2'd3;
    end else begin
      if (run_go) begin
        run_q  <= 1'b1;
        mode_q <= run_mode;
      end else if (run_end) begin
        run_q <= 1'b0;
      end
      end_age_q <= run_end ? 2'd0 : ((end_age_q == 2'd3) ? 2'd3 : end_age_q + 2'd1);
    end
  end

  always @(posedge clk) begin
    if (run_go) begin
      held_n <= set_n;
      held_l <= set_l;
      held_d <= set_d;
      held_i <= set_i;
      held_s <= set_s;
      held_p <= set_p;
    end
  end

  always @(*) begin
    if (!rst_n) assume (!run_go && !abort_req);
    if (run_go) begin
      assume (!run_q && end_age_q >= 2'd2);
      assume (set_n >= 1 && set_n <= N_MAX);
      assume (set_l >= 1 && set_l <= L_MAX);
      assume (set_d >= 1 && set_d <= D_MAX);
      assume (set_i <= I_MAX);
      assume (set_s >= 1 && set_s <= S_MAX);
      assume (set_p >= 1 && set_p <= AST_LBIST_P_MAX);
    end
    if (run_q) begin
      assume (set_n == held_n && set_l == held_l && set_d == held_d);
      assume (set_i == held_i && set_s == held_s && set_p == held_p);
    end
  end
