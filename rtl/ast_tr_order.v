// ============================================================================
// ast_tr_order.v : transparent slice address order, issue stage
// ============================================================================

module ast_tr_order #(
    parameter integer ADDR_W = 8
) (
    clk,
    rst_n,
    slice_log2,
    order,
    down,
    load,
    step,
    addr_is
);

  `include "ast_defs.vh"
  `include "ast_ca_rules.vh"

  localparam integer SIZE_LOG2_W = 4;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire [SIZE_LOG2_W-1:0] slice_log2;
  input wire [AST_ENT_ORD_W-1:0] order;
  input wire down;
  input wire load;
  input wire step;
  output reg [ADDR_W-1:0] addr_is;

  // ==========================================================================
  // Automaton steps at the slice widths
  // ==========================================================================
  function [ADDR_W-1:0] ca_back;
    input [SIZE_LOG2_W-1:0] width;
    input [ADDR_W-1:0] cells;
    reg [AST_CA_MAX_W-1:0] wide;
    begin
      wide = {{(AST_CA_MAX_W - ADDR_W) {1'b0}}, cells};
      case (width)
        4'd4: wide = ast_ca_back(5'd4, wide);
        4'd5: wide = ast_ca_back(5'd5, wide);
        4'd6: wide = ast_ca_back(5'd6, wide);
        4'd7: wide = ast_ca_back(5'd7, wide);
        4'd8: wide = ast_ca_back(5'd8, wide);
        default: wide = {AST_CA_MAX_W{1'b0}};
      endcase
      ca_back = wide[ADDR_W-1:0];
    end
  endfunction

  function [ADDR_W-1:0] ca_forward;
    input [ADDR_W-1:0] cells;
    input [ADDR_W-1:0] rule;
    input [ADDR_W-1:0] keep;
    begin
      ca_forward = ((cells << 1) ^ (cells >> 1) ^ (rule & cells)) & keep;
    end
  endfunction

  // ==========================================================================
  // Slice constants, registered
  // ==========================================================================
  // The up sequence of every order starts at address 0. A down element starts
  // at the last up position, which is held here with its address.
  // verilator lint_off UNUSEDSIGNAL
  wire [AST_CA_MAX_W-1:0] rule_wide = ast_ca_rule({1'b0, slice_log2});
  wire [AST_CA_MAX_W-1:0] last_wide = ast_ca_last({1'b0, slice_log2});
  // verilator lint_on UNUSEDSIGNAL
  wire [ADDR_W-1:0] slice_mask = ~({ADDR_W{1'b1}} << slice_log2);
  wire [ADDR_W-1:0] half = slice_mask ^ (slice_mask >> 1);
  wire is_ca = (order == AST_ORD_CA);

  reg [ADDR_W-1:0] mask_q;
  reg [ADDR_W-1:0] rule_q;
  reg [ADDR_W-1:0] down_pos_q;
  reg [ADDR_W-1:0] down_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q      <= {ADDR_W{1'b0}};
      rule_q      <= {ADDR_W{1'b0}};
      down_pos_q  <= {ADDR_W{1'b0}};
      down_addr_q <= {ADDR_W{1'b0}};
    end else begin
      mask_q      <= slice_mask;
      rule_q      <= rule_wide[ADDR_W-1:0];
      down_pos_q  <= is_ca ? last_wide[ADDR_W-1:0] : slice_mask;
      down_addr_q <= is_ca ? last_wide[ADDR_W-1:0] : (order == AST_ORD_LINEAR) ? slice_mask : half;
    end
  end

  // ==========================================================================
  // Running element
  // ==========================================================================
  // pos_q is the index into the up sequence, or the automaton state, which is
  // the address itself in a slice of one column.
  reg [ADDR_W-1:0] pos_q;
  reg [AST_ENT_ORD_W-1:0] order_q;
  reg down_q;

  // ==========================================================================
  // Step to the next address
  // ==========================================================================
  reg [ADDR_W-1:0] pos_next;
  reg [ADDR_W-1:0] addr_next;

  wire [ADDR_W-1:0] ca_seed = {{(ADDR_W - 1) {1'b0}}, 1'b1};
  wire ca_at_zero = (pos_q == {ADDR_W{1'b0}});
  wire ca_at_seed = (pos_q == ca_seed);

  always @(*) begin
    if (order_q == AST_ORD_CA) begin
      if (down_q) pos_next = ca_at_seed ? {ADDR_W{1'b0}} : ca_back(slice_log2, pos_q);
      else pos_next = ca_at_zero ? ca_seed : ca_forward(pos_q, rule_q, mask_q);
    end else begin
      pos_next = down_q ? pos_q - 1'b1 : pos_q + 1'b1;
    end

    case (order_q)
      AST_ORD_COMPLEMENT: begin
        addr_next = pos_next[0] ? ~(pos_next >> 1) & mask_q : pos_next >> 1;
      end
      AST_ORD_GRAY: begin
        addr_next = pos_next ^ (pos_next >> 1);
      end
      default: begin
        addr_next = pos_next;
      end
    endcase
  end

  // ==========================================================================
  // Address
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_is <= {ADDR_W{1'b0}};
      pos_q   <= {ADDR_W{1'b0}};
      order_q <= AST_ORD_LINEAR;
      down_q  <= 1'b0;
    end else if (load) begin
      addr_is <= down ? down_addr_q : {ADDR_W{1'b0}};
      pos_q   <= down ? down_pos_q : {ADDR_W{1'b0}};
      order_q <= order;
      down_q  <= down;
    end else if (step) begin
      addr_is <= addr_next;
      pos_q   <= pos_next;
    end
  end

endmodule
