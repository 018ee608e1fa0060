// ============================================================================
// ast_lbist_prpg.v : ring generator and channel input register
// ============================================================================

module ast_lbist_prpg (
    clk,
    rst_n,
    ch_in_valid,
    ch_in,
    seed,
    seed_load,
    clear,
    step,
    inject,
    ch_word_valid,
    state,
    state_next
);

  `include "ast_lbist_defs.vh"

  parameter integer E = 1;
  parameter [AST_LBIST_RING_W-1:0] RING_POLY = {AST_LBIST_RING_W{1'b0}};
  parameter [AST_LBIST_MAX_E*AST_LBIST_TAP_W-1:0] INJ = {AST_LBIST_MAX_E * AST_LBIST_TAP_W{1'b0}};

  localparam integer RING_W = AST_LBIST_RING_W;
  localparam integer TAP_W = AST_LBIST_TAP_W;
  localparam integer TOP = RING_W - 1;
  localparam integer INT_W = 32;

  input wire clk;
  input wire rst_n;

  // tester channel pins
  input wire ch_in_valid;
  input wire [E-1:0] ch_in;

  // controls
  input wire [RING_W-1:0] seed;
  input wire seed_load;
  input wire clear;
  input wire step;
  input wire inject;

  output wire ch_word_valid;
  output wire [RING_W-1:0] state;
  output wire [RING_W-1:0] state_next;

  // ==========================================================================
  // Channel input register
  // ==========================================================================
  reg word_valid_q;
  reg [E-1:0] word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_q       <= {E{1'b0}};
    end else begin
      word_valid_q <= ch_in_valid;
      word_q       <= ch_in;
    end
  end

  assign ch_word_valid = word_valid_q;

  // ==========================================================================
  // Injection
  // ==========================================================================
  // Each stage takes the XOR of the channels whose tap it is.
  wire [RING_W-1:0] inject_bits;

  genvar stage;
  genvar channel;
  generate
    for (stage = 0; stage < RING_W; stage = stage + 1) begin : g_stage
      wire [E-1:0] hits;

      for (channel = 0; channel < E; channel = channel + 1) begin : g_channel
        localparam integer TAP = {{(INT_W - TAP_W) {1'b0}}, INJ[channel*TAP_W+:TAP_W]};
        if (TAP == stage) begin : g_tap
          assign hits[channel] = word_q[channel];
        end else begin : g_other
          assign hits[channel] = 1'b0;
        end
      end

      assign inject_bits[stage] = inject & (^hits);
    end
  endgenerate

  // ==========================================================================
  // Ring step
  // ==========================================================================
  reg  [RING_W-1:0] ring_q;
  wire [RING_W-1:0] rotated;
  wire [RING_W-1:0] feedback;

  assign rotated    = {ring_q[TOP-1:0], ring_q[TOP]};
  assign feedback   = {RING_W{ring_q[TOP]}} & {RING_POLY[TOP:1], 1'b0};
  assign state_next = rotated ^ feedback ^ inject_bits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_q <= {RING_W{1'b0}};
    end else if (seed_load) begin
      ring_q <= seed;
    end else if (clear) begin
      ring_q <= {RING_W{1'b0}};
    end else if (step) begin
      ring_q <= state_next;
    end
  end

  assign state = ring_q;

endmodule
