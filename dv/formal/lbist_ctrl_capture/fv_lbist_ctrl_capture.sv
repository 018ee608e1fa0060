// ============================================================================
// fv_lbist_ctrl_capture.sv : formal harness, capture pulses and scan enable
// ============================================================================

module fv_lbist_ctrl_capture (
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
  localparam integer LEVEL_W = 3;
  localparam [LEVEL_W-1:0] LEVEL_MAX = {LEVEL_W{1'b1}};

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

  // ==========================================================================
  // Scan enable history and capture sequences
  // ==========================================================================
  wire shift = core_clk_en & scan_en;
  wire capture = core_clk_en & ~scan_en;

  reg scan_en_q;
  reg [LEVEL_W-1:0] level_q;
  reg [LEVEL_W-1:0] hold_q;
  reg [LEVEL_W-1:0] captures_q;

  // cycles up to this one in which scan_en has had its present value
  wire [LEVEL_W-1:0] level = (scan_en != scan_en_q) ? 1 :
      ((level_q == LEVEL_MAX) ? LEVEL_MAX : level_q + 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en_q  <= 1'b0;
      level_q    <= LEVEL_MAX;
      hold_q     <= 0;
      captures_q <= 0;
    end else begin
      scan_en_q  <= scan_en;
      level_q    <= level;
      hold_q     <= core_clk_en ? set_s[LEVEL_W-1:0] : ((hold_q != 0) ? hold_q - 1 : 0);
      captures_q <= capture ? captures_q + 1 : 0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      // scan_en held S cycles before and after every pulse edge
      if (core_clk_en) assert ({1'b0, level} >= set_s);
      if (hold_q != 0) assert (scan_en == scan_en_q);

      // P captures in consecutive cycles
      if (capture) assert (captures_q < set_p);
      if (!capture && captures_q != 0) assert (captures_q == set_p);

      // pulses and scan_en only in test mode
      if (core_clk_en) assert (test_mode);
      if (scan_en) assert (test_mode);
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (capture && captures_q == 3 && mode_q);
      cover (capture && captures_q == 3 && !mode_q);
      cover (shift && scan_en_q && level == set_s && set_s == 3);
    end
  end

endmodule
