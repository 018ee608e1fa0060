// ============================================================================
// ast_lbist_misr.v : 32-bit MISR and golden compare
// ============================================================================

module ast_lbist_misr (
    clk,
    rst_n,
    clear,
    enable,
    in_valid,
    in_data,
    golden,
    state,
    match
);

  `include "ast_lbist_defs.vh"

  parameter integer K = 2;
  parameter [AST_LBIST_MISR_W-1:0] MISR_POLY = {AST_LBIST_MISR_W{1'b0}};
  // The default table feeds every output into every stage. A row passes its own.
  parameter [AST_LBIST_MAX_K*AST_LBIST_MISR_W-1:0] MISR_IN = {AST_LBIST_MAX_K * AST_LBIST_MISR_W{1'b1}};

  localparam integer MISR_W = AST_LBIST_MISR_W;
  localparam integer TOP = MISR_W - 1;

  input wire clk;
  input wire rst_n;

  // controls
  input wire clear;
  input wire enable;

  // compactor output register
  input wire in_valid;
  input wire [K-1:0] in_data;

  input wire [MISR_W-1:0] golden;
  output wire [MISR_W-1:0] state;
  output wire match;

  // ==========================================================================
  // Input vector
  // ==========================================================================
  wire [MISR_W-1:0] in_vector;

  genvar stage;
  genvar out;
  generate
    for (stage = 0; stage < MISR_W; stage = stage + 1) begin : g_stage
      wire [K-1:0] hits;

      for (out = 0; out < K; out = out + 1) begin : g_out
        if (MISR_IN[out*MISR_W+stage]) begin : g_member
          assign hits[out] = in_data[out];
        end else begin : g_other
          assign hits[out] = 1'b0;
        end
      end

      assign in_vector[stage] = ^hits;
    end
  endgenerate

  // ==========================================================================
  // Signature register
  // ==========================================================================
  reg  [MISR_W-1:0] misr_q;
  wire [MISR_W-1:0] rotated;
  wire [MISR_W-1:0] feedback;
  wire [MISR_W-1:0] misr_next;

  assign rotated   = {misr_q[TOP-1:0], misr_q[TOP]};
  assign feedback  = {MISR_W{misr_q[TOP]}} & {MISR_POLY[TOP:1], 1'b0};
  assign misr_next = rotated ^ feedback ^ in_vector;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_q <= {MISR_W{1'b0}};
    end else if (clear) begin
      misr_q <= {MISR_W{1'b0}};
    end else if (enable && in_valid) begin
      misr_q <= misr_next;
    end
  end

  assign state = misr_q;
  assign match = (misr_q == golden);

endmodule
