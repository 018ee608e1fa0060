// ============================================================================
// fv_lbist_misr.sv : formal harness, unload pipeline into the MISR
// ============================================================================

`ifndef FV_CONFIG
`define FV_CONFIG 4
`endif

module fv_lbist_misr (
    clk,
    rst_n,
    chain_so,
    sample,
    sample_valid,
    mask,
    clear,
    enable,
    golden
);

  `include "ast_lbist_defs.vh"

  localparam integer CONFIG = `FV_CONFIG;

  `include "ast_lbist_cfg.vh"

  localparam integer CH = AST_LBIST_CH;
  localparam integer K = AST_LBIST_K;
  localparam integer W = AST_LBIST_MISR_W;

  input wire clk;
  input wire rst_n;
  input wire [CH-1:0] chain_so;
  input wire sample;
  input wire sample_valid;
  input wire [CH-1:0] mask;
  input wire clear;
  input wire enable;
  input wire [W-1:0] golden;

  // ==========================================================================
  // Units, connected as in the block
  // ==========================================================================
  wire [K-1:0] ch_out;
  wire ch_out_valid;
  wire [W-1:0] state;
  wire match;

  ast_lbist_compactor #(
      .CH  (CH),
      .K   (K),
      .COLS(AST_LBIST_COLS)
  ) u_compactor (
      .clk         (clk),
      .rst_n       (rst_n),
      .chain_so    (chain_so),
      .sample      (sample),
      .sample_valid(sample_valid),
      .mask        (mask),
      .ch_out      (ch_out),
      .ch_out_valid(ch_out_valid)
  );

  ast_lbist_misr #(
      .K        (K),
      .MISR_POLY(AST_LBIST_MISR_POLY),
      .MISR_IN  (AST_LBIST_MISR_IN)
  ) u_misr (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .enable  (enable),
      .in_valid(ch_out_valid),
      .in_data (ch_out),
      .golden  (golden),
      .state   (state),
      .match   (match)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The units start in reset. Later resets are free.
  reg started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) if (!started) assume (!rst_n);

  // ==========================================================================
  // Environment
  // ==========================================================================
  // CHAIN_MASK is a setting and holds while a shift is in the pipeline. The
  // control never clears the MISR at an edge at which it takes data.
  reg taken_q;
  reg [CH-1:0] mask_q;

  wire taken = sample & sample_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      mask_q  <= 0;
    end else begin
      taken_q <= taken;
      mask_q  <= mask;
    end
  end

  always @(*) begin
    if (taken_q) assume (mask == mask_q);
    if (clear) assume (!(enable && ch_out_valid));
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  function [K-1:0] compact(input [CH-1:0] so, input [CH-1:0] off);
    integer c;
    begin
      compact = 0;
      for (c = 0; c < CH; c = c + 1)
        if (so[c] && !off[c]) compact = compact ^ AST_LBIST_COLS[c*AST_LBIST_MAX_K+:K];
    end
  endfunction

  function [W-1:0] misr_next(input [W-1:0] m, input [K-1:0] y);
    integer i;
    integer k;
    begin
      misr_next[0] = m[W-1];
      for (i = 1; i < W; i = i + 1) misr_next[i] = m[i-1] ^ (AST_LBIST_MISR_POLY[i] & m[W-1]);
      for (k = 0; k < K; k = k + 1)
        if (y[k]) misr_next = misr_next ^ AST_LBIST_MISR_IN[k*W+:W];
    end
  endfunction

  // chain output sample, compactor output register and MISR
  reg sampled_valid_q;
  reg [K-1:0] sampled_q;
  reg out_valid_q;
  reg [K-1:0] out_q;
  reg [W-1:0] misr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_valid_q <= 1'b0;
      sampled_q       <= 0;
      out_valid_q     <= 1'b0;
      out_q           <= 0;
      misr_q          <= 0;
    end else begin
      sampled_valid_q <= taken;
      if (taken) sampled_q <= compact(chain_so, mask);
      out_valid_q <= sampled_valid_q;
      if (sampled_valid_q) out_q <= sampled_q;
      if (clear) misr_q <= 0;
      else if (enable && out_valid_q) misr_q <= misr_next(misr_q, out_q);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      // ch_out_valid exactly two edges after a sample with sample_valid
      assert (ch_out_valid == out_valid_q);
      assert (ch_out == out_q);

      // the MISR takes exactly the valid unload data
      assert (state == misr_q);
      assert (match == (state == golden));
    end
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (ch_out_valid && out_valid_q && enable && state != 0 && match);
      cover (ch_out_valid && $past(ch_out_valid) && ch_out != $past(ch_out));
    end
  end

endmodule
