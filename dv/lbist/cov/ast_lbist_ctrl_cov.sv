// ============================================================================
// ast_lbist_ctrl_cov.sv : run phase, settings and channel word cover points
// ============================================================================

module ast_lbist_ctrl_cov (
    clk,
    rst_n,
    run_go,
    run_mode,
    abort_req,
    set_n,
    set_l,
    set_d,
    set_i,
    set_s,
    set_p,
    ch_word_valid,
    scan_en,
    core_clk_en,
    prpg_step,
    chain_load,
    run_end,
    overrun
);

  `include "ast_lbist_defs.vh"

  localparam integer WORD_W = AST_LBIST_L_W + 1;

  input logic clk;
  input logic rst_n;
  input logic run_go;
  input logic run_mode;
  input logic abort_req;
  input logic [AST_LBIST_N_W-1:0] set_n;
  input logic [AST_LBIST_L_W-1:0] set_l;
  input logic [AST_LBIST_D_W-1:0] set_d;
  input logic [AST_LBIST_I_W-1:0] set_i;
  input logic [AST_LBIST_S_W-1:0] set_s;
  input logic [AST_LBIST_P_W-1:0] set_p;
  input logic ch_word_valid;
  input logic scan_en;
  input logic core_clk_en;
  input logic prpg_step;
  input logic chain_load;
  input logic run_end;
  input logic overrun;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Run progress from the strobes
  // ==========================================================================
  // Counts cover the edges before the current cycle. An input of cycle b + 1
  // (abort_req, overrun) is thereby placed against the shifts and pulses
  // enabled at or before edge b.
  logic in_run_q;
  logic aborted_q;
  logic [AST_LBIST_L_W-1:0] shifts_q;
  logic [AST_LBIST_LOAD_W-1:0] loads_q;
  logic [AST_LBIST_P_W:0] pulses_q;
  logic [WORD_W-1:0] words_q;
  logic [AST_LBIST_L_W-1:0] shifts_next;
  logic load_full;
  logic capture_pulse;
  logic word_taken;

  assign load_full = shifts_q == set_l;
  assign shifts_next = load_full ? AST_LBIST_L_W'(1) : shifts_q + AST_LBIST_L_W'(1);
  assign capture_pulse = core_clk_en && !scan_en;
  assign word_taken = in_run_q && run_mode == AST_LBIST_MODE_COMPRESS && prpg_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run_q  <= 1'b0;
      aborted_q <= 1'b0;
      shifts_q  <= '0;
      loads_q   <= '0;
      pulses_q  <= '0;
      words_q   <= '0;
    end else if (run_go) begin
      in_run_q  <= 1'b1;
      aborted_q <= 1'b0;
      shifts_q  <= '0;
      loads_q   <= '0;
      pulses_q  <= '0;
      words_q   <= '0;
    end else begin
      if (run_end) in_run_q <= 1'b0;
      if (abort_req) aborted_q <= 1'b1;
      if (chain_load) begin
        shifts_q <= shifts_next;
        pulses_q <= '0;
        if (shifts_next == set_l) loads_q <= loads_q + AST_LBIST_LOAD_W'(1);
      end else if (capture_pulse && pulses_q != '1) begin
        pulses_q <= pulses_q + 1'b1;
      end
      if (word_taken) words_q <= load_full ? WORD_W'(1) : words_q + WORD_W'(1);
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  logic last_load;
  logic entry;
  logic in_load;
  logic in_capture;
  logic in_exit;

  assign last_load = loads_q == AST_LBIST_LOAD_W'(set_n) + AST_LBIST_LOAD_W'(1);
  assign entry = in_run_q && loads_q == '0 && shifts_q == '0;
  assign in_load = in_run_q && shifts_q != '0 && !load_full;
  assign in_capture = in_run_q && load_full && !last_load && pulses_q < {1'b0, set_p};
  assign in_exit = in_run_q && load_full && last_load;

  // ==========================================================================
  // ABORT in each phase, the first of its run
  // ==========================================================================
  cov_abort_entry :
  cover property (disable iff (!rst_n) abort_req && !aborted_q && (entry || run_go));

  cov_abort_load :
  cover property (disable iff (!rst_n) abort_req && !aborted_q && in_load);

  cov_abort_capture :
  cover property (disable iff (!rst_n) abort_req && !aborted_q && in_capture);

  cov_abort_exit :
  cover property (disable iff (!rst_n) abort_req && !aborted_q && in_exit);

  cov_abort_compress_load :
  cover property (disable iff (!rst_n)
                  abort_req && !aborted_q && run_mode == AST_LBIST_MODE_COMPRESS && in_load);

  // ==========================================================================
  // Dropped channel words
  // ==========================================================================
  cov_overrun_entry :
  cover property (disable iff (!rst_n) overrun && entry);

  cov_overrun_capture :
  cover property (disable iff (!rst_n) overrun && in_capture);

  cov_overrun_last :
  cover property (disable iff (!rst_n) overrun && in_exit);

  cov_overrun_abort :
  cover property (disable iff (!rst_n) overrun && aborted_q && !in_exit);

  // ==========================================================================
  // Gaps in the word stream of an open window
  // ==========================================================================
  logic gap;

  assign gap = in_run_q && run_mode == AST_LBIST_MODE_COMPRESS && !aborted_q && !ch_word_valid &&
      words_q != '0 && !load_full;

  cov_gap_init :
  cover property (disable iff (!rst_n) gap && words_q < WORD_W'(set_i));

  cov_gap_last_word :
  cover property (disable iff (!rst_n) gap && words_q == WORD_W'(set_i) + WORD_W'(set_l) - 1'b1);

  // ==========================================================================
  // Settings of runs that ran to their end
  // ==========================================================================
  logic full_run;
  logic full_selftest;

  assign full_run = run_end && !aborted_q;
  assign full_selftest = full_run && run_mode == AST_LBIST_MODE_SELFTEST;

  cov_shift_d1 :
  cover property (disable iff (!rst_n) full_selftest && set_d == AST_LBIST_D_W'(1));

  cov_shift_d16 :
  cover property (disable iff (!rst_n) full_selftest && set_d == AST_LBIST_D_W'(16));

  cov_setup_s1 :
  cover property (disable iff (!rst_n) full_run && set_s == AST_LBIST_S_W'(1));

  cov_setup_s15 :
  cover property (disable iff (!rst_n) full_run && set_s == AST_LBIST_S_W'(15));

  cov_pulses_p1 :
  cover property (disable iff (!rst_n) full_run && set_p == AST_LBIST_P_W'(1));

  cov_pulses_p2 :
  cover property (disable iff (!rst_n) full_run && set_p == AST_LBIST_P_W'(2));

  cov_pulses_p3 :
  cover property (disable iff (!rst_n) full_run && set_p == AST_LBIST_P_W'(3));

  cov_pulses_p4 :
  cover property (disable iff (!rst_n) full_run && set_p == AST_LBIST_P_W'(4));

  cov_init_zero :
  cover property (disable iff (!rst_n)
                  full_run && run_mode == AST_LBIST_MODE_COMPRESS && set_i == '0);

  cov_init_max :
  cover property (disable iff (!rst_n)
                  full_run && run_mode == AST_LBIST_MODE_COMPRESS && set_i == '1);

  // ==========================================================================
  // Reset inside a load and a capture sequence
  // ==========================================================================
  // The reset is asynchronous, so the phase of the cycle before it is kept
  // in flops that the reset does not clear. They start at 0 because a
  // random start state would report a hit at the first reset.
  logic load_before = 1'b0;
  logic capture_before = 1'b0;
  logic compress_load_before = 1'b0;

  always_ff @(posedge clk) begin
    load_before <= rst_n && in_load;
    capture_before <= rst_n && in_capture;
    compress_load_before <= rst_n && in_load && run_mode == AST_LBIST_MODE_COMPRESS;
  end

  cov_reset_load :
  cover property (!rst_n && load_before);

  cov_reset_capture :
  cover property (!rst_n && capture_before);

  cov_reset_compress_load :
  cover property (!rst_n && compress_load_before);

endmodule

bind ast_lbist_ctrl ast_lbist_ctrl_cov u_ctrl_cov (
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
    .scan_en      (scan_en),
    .core_clk_en  (core_clk_en),
    .prpg_step    (prpg_step),
    .chain_load   (chain_load),
    .run_end      (run_end),
    .overrun      (overrun)
);
