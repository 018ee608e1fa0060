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

  `include "fv_lbist_ctrl_env.svh"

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
