// ============================================================================
// fv_lbist_ctrl_words.sv : formal harness, channel words of a compression run
// ============================================================================

module fv_lbist_ctrl_words (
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
  // Load windows
  // ==========================================================================
  // A window opens 2S - 1 edges after run_go or after the last capture
  // pulse, and closes after its L-th shift word.
  wire capture = core_clk_en & ~scan_en;

  reg aborted_q;
  reg [AGE_W-1:0] since_anchor_q;
  reg [3:0] words_q;
  reg [3:0] shift_words_q;
  reg closed_q;

  wire compress = run_q && mode_q;
  wire aborted = aborted_q || abort_req;
  wire [AGE_W-1:0] since_anchor = capture ? 0 :
      ((since_anchor_q == AGE_MAX) ? AGE_MAX : since_anchor_q + 1);
  wire window_open = compress && !closed_q && !aborted
      && {4'd0, since_anchor} + 1 >= 2 * {8'd0, set_s};
  wire window_close = chain_load && ({9'd0, shift_words_q} == set_l - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q      <= 1'b0;
      since_anchor_q <= AGE_MAX;
      words_q        <= 0;
      shift_words_q  <= 0;
      closed_q       <= 1'b0;
    end else if (run_go) begin
      aborted_q      <= abort_req;
      since_anchor_q <= 0;
      words_q        <= 0;
      shift_words_q  <= 0;
      closed_q       <= 1'b0;
    end else begin
      if (run_q && abort_req) aborted_q <= 1'b1;
      since_anchor_q <= since_anchor;
      if (window_close) begin
        words_q       <= 0;
        shift_words_q <= 0;
        closed_q      <= 1'b1;
      end else begin
        words_q       <= words_q + {3'd0, prpg_step};
        shift_words_q <= shift_words_q + {3'd0, chain_load};
        if (capture) closed_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      // each word of a compression run steps the ring or sets OVERRUN
      if (compress && ch_word_valid) assert (prpg_step != overrun);
      if (compress && prpg_step) assert (ch_word_valid);
      if (ch_word_valid && window_open) assert (prpg_step);
      if (compress && ch_word_valid && !window_open) assert (overrun);
      if (overrun) assert (compress && ch_word_valid);
      if (!run_q) assert (!prpg_step);

      // the first I words of a window initialize, the next L shift
      if (compress && prpg_step) assert (chain_load == ({12'd0, words_q} >= {12'd0, set_i}));
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (compress && overrun && !aborted);
      cover (compress && overrun && aborted);
      cover (compress && run_end && !aborted_q && set_n == 2 && set_i == 2);
    end
  end

endmodule
