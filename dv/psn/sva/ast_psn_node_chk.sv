// ============================================================================
// ast_psn_node_chk.sv : chain stage and register framing assertions
// ============================================================================

module ast_psn_node_chk (
    clk,
    rst_n,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    reg_wr,
    reg_rd,
    field_enable,
    field_offset
);

  `include "ast_psn_defs.vh"

  parameter integer NODE_ID = 1;
  parameter integer W = 16;
  parameter integer CH = 1;
  parameter bit SCAN = 1'b1;

  localparam integer WORDS_PER_REG = AST_PSN_REG_W / W;
  localparam logic [AST_PSN_ID_W-1:0] OWN_ID = AST_PSN_ID_W'(NODE_ID);
  localparam logic [AST_PSN_ID_W-1:0] BCAST_ID = AST_PSN_ID_W'(AST_PSN_BCAST_ID);
  localparam logic [AST_PSN_POS_W-1:0] LAST_POS = AST_PSN_POS_W'(WORDS_PER_REG - 1);

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic [W-1:0] in_data;
  input logic [AST_PSN_SB_W-1:0] in_sb;
  input logic out_valid;
  input logic [W-1:0] out_data;
  input logic [AST_PSN_SB_W-1:0] out_sb;
  input logic reg_wr;
  input logic reg_rd;
  input logic field_enable;
  input logic [AST_PSN_OFFSET_W-1:0] field_offset;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Word decode
  // ==========================================================================
  logic [1:0] kind;
  logic [AST_PSN_ID_W-1:0] id;
  logic [AST_PSN_POS_W-1:0] pos;
  logic write;
  logic [AST_PSN_SB_FWORD_W-1:0] fword;
  logic own_read;
  logic own_write;
  logic [W-1:0] allow;

  assign kind = in_sb[AST_PSN_SB_KIND_LSB+:2];
  assign id = in_sb[AST_PSN_SB_ID_LSB+:AST_PSN_ID_W];
  assign pos = in_sb[AST_PSN_SB_POS_LSB+:AST_PSN_POS_W];
  assign write = in_sb[AST_PSN_SB_WRITE_BIT];
  assign fword = in_sb[AST_PSN_SB_FWORD_LSB+:AST_PSN_SB_FWORD_W];

  assign own_read = in_valid && kind == AST_PSN_KIND_REG && !write && id == OWN_ID;
  assign own_write = in_valid && kind == AST_PSN_KIND_REG && write &&
      (id == OWN_ID || id == BCAST_ID);

  // bits that this node may change: a read word, or the first CH bits of the field
  always_comb begin
    for (int i = 0; i < W; i++) begin
      int frame_bit;
      frame_bit = int'(fword) * W + i;
      if (own_read) begin
        allow[i] = 1'b1;
      end else begin
        allow[i] = SCAN && in_valid && kind == AST_PSN_KIND_SCAN && field_enable &&
            frame_bit >= int'(field_offset) && frame_bit < int'(field_offset) + CH;
      end
    end
  end

  // previous cycle, held here so that the data check is one expression
  logic past_valid;
  logic [W-1:0] data_q;
  logic [W-1:0] allow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
      data_q     <= '0;
      allow_q    <= '0;
    end else begin
      past_valid <= 1'b1;
      data_q     <= in_data;
      allow_q    <= allow;
    end
  end

  // ==========================================================================
  // Word order and count
  // ==========================================================================
  a_valid_delay :
  assert property (past_valid |-> out_valid == $past(in_valid));

  a_sideband_delay :
  assert property (past_valid |-> out_sb == $past(in_sb));

  a_data_delay :
  assert property (past_valid && out_valid |-> ((out_data ^ data_q) & ~allow_q) == '0);

  // ==========================================================================
  // Register framing
  // ==========================================================================
  a_one_write_per_register :
  assert property (reg_wr == (own_write && pos == LAST_POS));

  a_one_read_per_register :
  assert property (reg_rd == (own_read && pos == 0));

  a_read_write_apart :
  assert property (!(reg_wr && reg_rd));

endmodule

bind ast_psn_node ast_psn_node_chk #(
    .NODE_ID(NODE_ID),
    .W      (W),
    .CH     (CH),
    .SCAN   (KIND == AST_PSN_NODE_SCAN)
) u_node_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_data     (in_data),
    .in_sb       (in_sb),
    .out_valid   (out_valid),
    .out_data    (out_data),
    .out_sb      (out_sb),
    .reg_wr      (reg_wr),
    .reg_rd      (reg_rd),
    .field_enable(field_enable),
    .field_offset(field_offset)
);
