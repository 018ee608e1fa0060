// ============================================================================
// ast_addr_gen_chk.sv : address generator contract and sequence checks
// ============================================================================

module ast_addr_gen_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [16:0] geo_words,
    input logic [16:0] geo_rows,
    input logic [ 2:0] geo_cmux_log2,
    input logic [ 4:0] geo_abits,
    input logic [ 2:0] nxt_order,
    input logic        nxt_down,
    input logic [ 4:0] nxt_i,
    input logic        load,
    input logic        step,
    input logic [15:0] addr_is,
    input logic        last
);

  `include "ast_defs.vh"

  function automatic int clog2(int value);
    int bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // ==========================================================================
  // Element tracking
  // ==========================================================================
  typedef int addr_list_t[$];

  logic                           loaded_q;
  logic                           moved_q;
  logic                           fresh_q;
  logic       [             16:0] visits_q;
  logic                           dup_q;
  logic                           short_q;
  logic                           reverse_bad_q;
  logic       [             16:0] words_q;
  logic       [AST_ENT_ORD_W-1:0] order_q;
  logic                           down_q;
  logic       [              4:0] i_q;
  bit                             seen              [int];
  addr_list_t                     current;
  addr_list_t                     finished          [longint];
  int                             reverse_pairs = 0;

  function automatic longint element_key(logic [16:0] words, logic [2:0] cmux_log2,
                                         logic [2:0] order, logic [4:0] i, logic down);
    return {words, cmux_log2, order, (order == AST_ORD_POW2) ? i : 5'd0, down};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      moved_q  <= 1'b0;
      fresh_q  <= 1'b0;
      visits_q <= '0;
      words_q  <= '0;
      order_q  <= '0;
      down_q   <= 1'b0;
      i_q      <= '0;
    end else begin
      moved_q <= load || step;
      fresh_q <= load;
      if (load) begin
        loaded_q <= 1'b1;
        visits_q <= '0;
        words_q  <= geo_words;
        order_q  <= nxt_order;
        down_q   <= nxt_down;
        i_q      <= nxt_i;
      end else if (step) begin
        visits_q <= visits_q + 1'b1;
      end
    end
  end

  // Scoreboard of the running element. A complete element is kept and the
  // opposite direction of the same order, once complete, must be its reverse.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_q         <= 1'b0;
      short_q       <= 1'b0;
      reverse_bad_q <= 1'b0;
      seen.delete();
      current.delete();
    end else if (moved_q) begin
      if (fresh_q) begin
        seen.delete();
        current.delete();
      end
      dup_q <= seen.exists(addr_is);
      seen[addr_is] = 1'b1;
      current.push_back(addr_is);
      short_q <= last && (seen.size() != words_q);
      reverse_bad_q <= 1'b0;
      if (last && seen.size() == words_q) begin
        automatic longint key = element_key(words_q, geo_cmux_log2, order_q, i_q, down_q);
        automatic longint other = element_key(words_q, geo_cmux_log2, order_q, i_q, !down_q);
        finished[key] = current;
        if (finished.exists(other)) begin
          reverse_pairs++;
          foreach (current[k]) begin
            if (finished[other][current.size()-1-k] != current[k]) reverse_bad_q <= 1'b1;
          end
        end
      end
    end else begin
      dup_q         <= 1'b0;
      short_q       <= 1'b0;
      reverse_bad_q <= 1'b0;
    end
  end

  final $display("ast_addr_gen_chk: %0d up and down pairs compared", reverse_pairs);

  // ==========================================================================
  // Strobe contract
  // ==========================================================================
  a_load_step_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && step));

  a_no_step_past_last :
  assert property (@(posedge clk) disable iff (!rst_n) step && !load |-> loaded_q && !last);

  a_order_legal :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> nxt_order <= AST_ORD_CA);

  a_pow2_i_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    load && nxt_order == AST_ORD_POW2 |-> nxt_i < geo_abits);

  a_rows_pow2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    load && (nxt_order == AST_ORD_GRAY || nxt_order == AST_ORD_CA)
    |-> (geo_rows & (geo_rows - 1'b1)) == '0);

  a_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
    load |-> geo_words == (geo_rows << geo_cmux_log2) && geo_abits == clog2(
      geo_words
  ));

  // The first address is precomputed in the cycle before the load cycle.
  a_segment_setup :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> $stable(
      {nxt_order, nxt_down, nxt_i, geo_words, geo_rows, geo_cmux_log2, geo_abits}
  ));

  a_geometry_held :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> geo_words == words_q);

  // ==========================================================================
  // Address and last flag
  // ==========================================================================
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !load && !step |=> $stable(
      addr_is
  ) && $stable(
      last
  ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({addr_is, last}));

  a_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> addr_is < words_q);

  a_last_after_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    loaded_q |-> last == (visits_q == words_q - 1'b1));

  a_visit_once :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_q);

  a_visit_all :
  assert property (@(posedge clk) disable iff (!rst_n) !short_q);

  a_down_reverses_up :
  assert property (@(posedge clk) disable iff (!rst_n) !reverse_bad_q);

  a_linear_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    step && order_q == AST_ORD_LINEAR |=> addr_is == (down_q ? $past(
      addr_is
  ) - 1'b1 : $past(
      addr_is
  ) + 1'b1));

endmodule

bind ast_addr_gen ast_addr_gen_chk u_ast_addr_gen_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .geo_words    (geo_words),
    .geo_rows     (geo_rows),
    .geo_cmux_log2(geo_cmux_log2),
    .geo_abits    (geo_abits),
    .nxt_order    (nxt_order),
    .nxt_down     (nxt_down),
    .nxt_i        (nxt_i),
    .load         (load),
    .step         (step),
    .addr_is      (addr_is),
    .last         (last)
);
