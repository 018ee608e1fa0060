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

  `include "fv_lbist_ctrl_env.svh"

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
