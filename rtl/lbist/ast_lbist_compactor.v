// ============================================================================
// ast_lbist_compactor.v : chain mask, XOR compactor and output register
// ============================================================================

module ast_lbist_compactor (
    clk,
    rst_n,
    chain_so,
    sample,
    sample_valid,
    mask,
    ch_out,
    ch_out_valid
);

  `include "ast_lbist_defs.vh"

  parameter integer CH = AST_LBIST_MIN_CH;
  parameter integer K = 2;
  // The default table ties every chain to every output. A row passes its own.
  parameter [AST_LBIST_MAX_CH*AST_LBIST_MAX_K-1:0] COLS = {AST_LBIST_MAX_CH * AST_LBIST_MAX_K{1'b1}};

  localparam integer COL_W = AST_LBIST_MAX_K;

  input wire clk;
  input wire rst_n;

  // chain outputs and unload controls
  input wire [CH-1:0] chain_so;
  input wire sample;
  input wire sample_valid;
  input wire [CH-1:0] mask;

  output wire [K-1:0] ch_out;
  output wire ch_out_valid;

  // ==========================================================================
  // Chain output register
  // ==========================================================================
  // The mask is applied ahead of this register, so that only XOR gates lie
  // between it and the output register. CHAIN_MASK cannot change during a
  // run, which makes this the same as masking after the register.
  reg [CH-1:0] unload_q;
  reg unload_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_q       <= {CH{1'b0}};
      unload_valid_q <= 1'b0;
    end else begin
      unload_valid_q <= sample & sample_valid;
      if (sample) begin
        unload_q <= chain_so & ~mask;
      end
    end
  end

  // ==========================================================================
  // Compactor
  // ==========================================================================
  // An output XORs at most 2^(K-2) chains, 64 at K = 8, so each tree has at
  // most six levels.
  wire [K-1:0] compacted;

  genvar out;
  genvar chain;
  generate
    for (out = 0; out < K; out = out + 1) begin : g_out
      wire [CH-1:0] members;

      for (chain = 0; chain < CH; chain = chain + 1) begin : g_chain
        if (COLS[chain*COL_W+out]) begin : g_member
          assign members[chain] = unload_q[chain];
        end else begin : g_other
          assign members[chain] = 1'b0;
        end
      end

      assign compacted[out] = ^members;
    end
  endgenerate

  // ==========================================================================
  // Compactor output register
  // ==========================================================================
  reg [K-1:0] out_q;
  reg out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q       <= {K{1'b0}};
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= unload_valid_q;
      if (unload_valid_q) begin
        out_q <= compacted;
      end
    end
  end

  assign ch_out       = out_q;
  assign ch_out_valid = out_valid_q;

endmodule
