// ============================================================================
// ast_tr_order_chk.sv : transparent slice order sequence checks
// ============================================================================

module ast_tr_order_chk #(
    parameter integer ADDR_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       3:0] slice_log2,
    input logic [       2:0] order,
    input logic              down,
    input logic              load,
    input logic              step,
    input logic [ADDR_W-1:0] addr_is
);

  `include "ast_defs.vh"

  localparam integer MAX_WORDS = 1 << ADDR_W;

  // ==========================================================================
  // Reference sequence
  // ==========================================================================
  // Up position i of each order, with the automaton stepped from its seed.
  function automatic int ca_state(input int width, input int index);
    int rule;
    int state;
    int next;
    case (width)
      4: rule = 'h05;
      5: rule = 'h01;
      6: rule = 'h01;
      7: rule = 'h04;
      8: rule = 'h06;
      default: rule = 0;
    endcase
    if (index == 0) return 0;
    state = 1;
    for (int n = 1; n < index; n++) begin
      next = 0;
      for (int m = 0; m < width; m++) begin
        if (((m > 0) && state[m-1]) ^ ((m < width - 1) && state[m+1]) ^ (rule[m] && state[m]))
          next |= 1 << m;
      end
      state = next;
    end
    return state;
  endfunction

  function automatic int visit(input int order_code, input int width, input int index);
    int size;
    size = 1 << width;
    case (order_code)
      AST_ORD_COMPLEMENT: return (index % 2 == 0) ? index / 2 : size - 1 - (index - 1) / 2;
      AST_ORD_GRAY: return index ^ (index >> 1);
      AST_ORD_CA: return ca_state(width, index);
      default: return index;
    endcase
  endfunction

  // ==========================================================================
  // Element tracking
  // ==========================================================================
  logic       loaded_q;
  logic       moved_q;
  logic       down_q;
  logic [2:0] order_q;
  int         visits_q;
  int         width_q;
  int         expected;
  bit         seen     [int];
  logic       dup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      moved_q  <= 1'b0;
      down_q   <= 1'b0;
      order_q  <= '0;
      visits_q <= 0;
      width_q  <= 0;
    end else begin
      moved_q <= load || step;
      if (load) begin
        loaded_q <= 1'b1;
        down_q   <= down;
        order_q  <= order;
        visits_q <= 0;
        width_q  <= slice_log2;
      end else if (step) begin
        visits_q <= visits_q + 1;
      end
    end
  end

  always_comb begin
    expected = visit(order_q, width_q, down_q ? (1 << width_q) - 1 - visits_q : visits_q);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_q <= 1'b0;
      seen.delete();
    end else if (moved_q) begin
      if (visits_q == 0) seen.delete();
      dup_q <= seen.exists(addr_is);
      seen[addr_is] = 1'b1;
    end else begin
      dup_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_load_step_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && step));

  a_order_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    load |-> order == AST_ORD_LINEAR || order == AST_ORD_COMPLEMENT || order == AST_ORD_GRAY ||
      (order == AST_ORD_CA && slice_log2 >= 4));

  a_width_legal :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> slice_log2 <= ADDR_W);

  a_no_step_past_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    step |-> loaded_q && visits_q < (1 << width_q) - 1);

  a_width_held :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> slice_log2 == width_q);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !load && !step |=> $stable(addr_is));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(addr_is));

  a_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) moved_q |-> addr_is == expected);

  a_visit_once :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_q);

endmodule

bind ast_tr_order ast_tr_order_chk #(
    .ADDR_W(ADDR_W)
) u_ast_tr_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .slice_log2(slice_log2),
    .order     (order),
    .down      (down),
    .load      (load),
    .step      (step),
    .addr_is   (addr_is)
);
