// ============================================================================
// ast_lbist_word_chk.sv : channel words of a compression run
// ============================================================================

module ast_lbist_word_chk (
    clk,
    rst_n,
    run_go,
    run_mode,
    abort_req,
    set_l,
    set_i,
    set_s,
    ch_word_valid,
    scan_en,
    core_clk_en,
    prpg_step,
    chain_load,
    run_end,
    overrun
);

  `include "ast_lbist_defs.vh"

  localparam longint AGE_MAX = 64'h0000_4000_0000_0000;

  input logic clk;
  input logic rst_n;
  input logic run_go;
  input logic run_mode;
  input logic abort_req;
  input logic [AST_LBIST_L_W-1:0] set_l;
  input logic [AST_LBIST_I_W-1:0] set_i;
  input logic [AST_LBIST_S_W-1:0] set_s;
  input logic ch_word_valid;
  input logic scan_en;
  input logic core_clk_en;
  input logic prpg_step;
  input logic chain_load;
  input logic run_end;
  input logic overrun;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Run
  // ==========================================================================
  logic run_q;
  logic mode_q;
  logic aborted_q;
  logic compress;
  logic aborted;

  assign compress = run_q && mode_q;
  assign aborted  = aborted_q || abort_req;

  // ==========================================================================
  // Load windows
  // ==========================================================================
  // A window opens 2S - 1 edges after run_go or after the last capture
  // pulse, and closes after its L-th shift word.
  logic   capture;
  longint since_anchor_q;
  longint since_anchor;
  longint words_q;
  longint shift_words_q;
  logic   closed_q;
  logic   window_open;
  logic   window_close;

  assign capture = core_clk_en & ~scan_en;
  assign since_anchor = capture ? 0 : ((since_anchor_q >= AGE_MAX) ? AGE_MAX : since_anchor_q + 1);
  assign window_open = compress && !closed_q && !aborted && since_anchor >= 2 * longint'(set_s) - 1;
  assign window_close = chain_load && (shift_words_q == longint'(set_l) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q          <= 1'b0;
      mode_q         <= 1'b0;
      aborted_q      <= 1'b0;
      since_anchor_q <= AGE_MAX;
      words_q        <= 0;
      shift_words_q  <= 0;
      closed_q       <= 1'b0;
    end else if (run_go) begin
      run_q          <= 1'b1;
      mode_q         <= run_mode;
      aborted_q      <= abort_req;
      since_anchor_q <= 0;
      words_q        <= 0;
      shift_words_q  <= 0;
      closed_q       <= 1'b0;
    end else begin
      if (run_end) run_q <= 1'b0;
      if (run_q && abort_req) aborted_q <= 1'b1;
      since_anchor_q <= since_anchor;
      if (window_close) begin
        words_q       <= 0;
        shift_words_q <= 0;
        closed_q      <= 1'b1;
      end else begin
        words_q       <= words_q + longint'(prpg_step);
        shift_words_q <= shift_words_q + longint'(chain_load);
        if (capture) closed_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Each word steps the ring or is flagged
  // ==========================================================================
  a_word_step_or_overrun :
  assert property (compress && ch_word_valid |-> prpg_step != overrun);

  a_step_needs_word :
  assert property (compress && prpg_step |-> ch_word_valid);

  a_word_in_window_taken :
  assert property (ch_word_valid && window_open |-> prpg_step);

  a_word_outside_window_dropped :
  assert property (compress && ch_word_valid && !window_open |-> overrun);

  a_overrun_in_compression_run :
  assert property (overrun |-> compress && ch_word_valid);

  a_no_step_outside_run :
  assert property (!run_q |-> !prpg_step);

  // ==========================================================================
  // Initialization and shift words
  // ==========================================================================
  a_shift_word_after_init :
  assert property (compress && prpg_step |-> chain_load == (words_q >= longint'(set_i)));

  a_known :
  assert property (!$isunknown({prpg_step, chain_load, overrun}));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_word_dropped :
  cover property (compress && overrun);

  c_back_to_back_shift_words :
  cover property (compress && chain_load ##1 chain_load);

  c_init_word :
  cover property (compress && prpg_step && !chain_load);

endmodule
