// ============================================================================
// ast_psn_node_cov.sv : scan field shape cover points
// ============================================================================

module ast_psn_node_cov #(
    parameter integer W    = 16,
    parameter integer CH   = 1,
    parameter bit     SCAN = 1'b1
) (
    clk,
    rst_n,
    in_valid,
    in_sb,
    reg_wr,
    reg_idx,
    reg_wdata,
    field_enable,
    field_offset,
    scan_shift
);

  `include "ast_psn_defs.vh"

  localparam integer SHIFT_W = (W == 8) ? 3 : (W == 16) ? 4 : 5;
  localparam integer BIT_W = AST_PSN_OFFSET_W + 2;

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [AST_PSN_SB_W-1:0] in_sb;
  input logic reg_wr;
  input logic [AST_PSN_IDX_W-1:0] reg_idx;
  input logic [AST_PSN_REG_W-1:0] reg_wdata;
  input logic field_enable;
  input logic [AST_PSN_OFFSET_W-1:0] field_offset;
  input logic scan_shift;

  default clocking cb @(posedge clk);
  endclocking

  // Mode of the host, kept from its SH_CTRL writes like the host's own bit
  logic compare_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compare_q <= 1'b0;
    else if (reg_wr && reg_idx == AST_PSN_R_SH_CTRL) compare_q <= reg_wdata[AST_PSN_SHC_COMPARE];
  end

  // ==========================================================================
  // Field shape at a shift frame's end
  // ==========================================================================
  logic [BIT_W-1:0] first_bit;
  logic [BIT_W-1:0] last_bit;
  logic shift_end;
  logic straddle;
  logic word_end;

  assign first_bit = BIT_W'(field_offset);
  assign last_bit = first_bit + BIT_W'(compare_q ? 3 * CH - 1 : CH - 1);
  assign shift_end = in_valid && in_sb[AST_PSN_SB_KIND_LSB+:2] == AST_PSN_KIND_SCAN &&
      in_sb[AST_PSN_SB_FEND_BIT] && !in_sb[AST_PSN_SB_CAPT_BIT] && field_enable;
  assign straddle = (first_bit >> SHIFT_W) != (last_bit >> SHIFT_W);
  assign word_end = &last_bit[SHIFT_W-1:0];

  // The shift that follows in the next cycle shows the field fitted.
  if (SCAN && W == 8) begin : g_w8
    cov_field_straddle_unload_w8 :
    cover property (disable iff (!rst_n) shift_end && straddle && !compare_q ##1 scan_shift);
    cov_field_straddle_compare_w8 :
    cover property (disable iff (!rst_n) shift_end && straddle && compare_q ##1 scan_shift);
    cov_field_word_end_unload_w8 :
    cover property (disable iff (!rst_n) shift_end && word_end && !compare_q ##1 scan_shift);
    cov_field_word_end_compare_w8 :
    cover property (disable iff (!rst_n) shift_end && word_end && compare_q ##1 scan_shift);
  end

  if (SCAN && W == 16) begin : g_w16
    cov_field_straddle_unload_w16 :
    cover property (disable iff (!rst_n) shift_end && straddle && !compare_q ##1 scan_shift);
    cov_field_straddle_compare_w16 :
    cover property (disable iff (!rst_n) shift_end && straddle && compare_q ##1 scan_shift);
    cov_field_word_end_unload_w16 :
    cover property (disable iff (!rst_n) shift_end && word_end && !compare_q ##1 scan_shift);
    cov_field_word_end_compare_w16 :
    cover property (disable iff (!rst_n) shift_end && word_end && compare_q ##1 scan_shift);
  end

  if (SCAN && W == 32) begin : g_w32
    cov_field_straddle_unload_w32 :
    cover property (disable iff (!rst_n) shift_end && straddle && !compare_q ##1 scan_shift);
    cov_field_straddle_compare_w32 :
    cover property (disable iff (!rst_n) shift_end && straddle && compare_q ##1 scan_shift);
    cov_field_word_end_unload_w32 :
    cover property (disable iff (!rst_n) shift_end && word_end && !compare_q ##1 scan_shift);
    cov_field_word_end_compare_w32 :
    cover property (disable iff (!rst_n) shift_end && word_end && compare_q ##1 scan_shift);
  end

endmodule

bind ast_psn_node ast_psn_node_cov #(
    .W   (W),
    .CH  (CH),
    .SCAN(KIND == AST_PSN_NODE_SCAN)
) u_node_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_sb       (in_sb),
    .reg_wr      (reg_wr),
    .reg_idx     (reg_idx),
    .reg_wdata   (reg_wdata),
    .field_enable(field_enable),
    .field_offset(field_offset),
    .scan_shift  (scan_shift)
);
