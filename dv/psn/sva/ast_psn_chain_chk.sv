// ============================================================================
// ast_psn_chain_chk.sv : word order and latency through the chain
// ============================================================================

module ast_psn_chain_chk #(
    parameter integer W         = 16,
    parameter integer NUM_NODES = 1
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    load_active,
    inj_valid,
    inj_data,
    head_valid,
    head_sb,
    out_valid,
    out_data
);

  `include "ast_psn_defs.vh"

  // pins to egress pins
  localparam integer LATENCY = NUM_NODES + 3;
  // pins to the chain head register
  localparam integer HEAD_DELAY = 2;

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [W-1:0] in_data;
  input logic load_active;
  input logic inj_valid;
  input logic [W-1:0] inj_data;
  input logic head_valid;
  input logic [AST_PSN_SB_W-1:0] head_sb;
  input logic out_valid;
  input logic [W-1:0] out_data;

  default clocking cb @(posedge clk);
  endclocking

  `include "ast_chk_reset.svh"

  // ==========================================================================
  // Accepted words
  // ==========================================================================
  // A word is accepted from the fuse controller while a load runs and from
  // the pins otherwise. Nothing is accepted while the block is in reset.
  logic taken;
  logic [W-1:0] taken_data;

  assign taken = rst_n & (load_active ? inj_valid : in_valid);
  assign taken_data = load_active ? inj_data : in_data;

  // kind of the word at the chain head, known one cycle after its decode
  logic [1:0] head_kind;
  logic head_passes;

  assign head_kind = head_sb[AST_PSN_SB_KIND_LSB+:2];
  assign head_passes = head_valid &
      ((head_kind == AST_PSN_KIND_HDR) | (head_kind == AST_PSN_KIND_DISC));

  // ==========================================================================
  // Count and latency
  // ==========================================================================
  a_word_leaves :
  assert property (taken |-> ##LATENCY out_valid);

  a_no_word_added :
  assert property (out_valid |-> $past(taken, LATENCY));

  a_head_in_step :
  assert property (head_valid == $past(taken, HEAD_DELAY));

  // ==========================================================================
  // Unchanged words
  // ==========================================================================
  a_passing_word_unchanged :
  assert property (head_passes |-> ##(LATENCY-HEAD_DELAY) out_data == $past(taken_data, LATENCY));

  // ==========================================================================
  // Cover
  // ==========================================================================
  c_back_to_back :
  cover property (taken ##1 taken ##(LATENCY-1) out_valid ##1 out_valid);

  c_injected_word :
  cover property (load_active && inj_valid ##LATENCY out_valid);

endmodule

bind ast_psn ast_psn_chain_chk #(
    .W        (AST_PSN_W),
    .NUM_NODES(AST_PSN_NUM_NODES)
) u_chain_chk (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .in_valid   (in_valid),
    .in_data    (in_data),
    .load_active(load_active),
    .inj_valid  (inj_valid),
    .inj_data   (inj_data),
    .head_valid (chain_valid[0]),
    .head_sb    (chain_sb[AST_PSN_SB_W-1:0]),
    .out_valid  (out_valid),
    .out_data   (out_data)
);
