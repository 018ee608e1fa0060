// ============================================================================
// ast_down_count_chk.sv : split down counter against a plain count
// ============================================================================

module ast_down_count_chk #(
    parameter integer WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             load,
    input logic [WIDTH-1:0] load_value,
    input logic             dec,
    input logic [WIDTH-1:0] count,
    input logic             at_one
);

  // ==========================================================================
  // Reference count
  // ==========================================================================
  logic [WIDTH-1:0] model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) model <= '0;
    else if (load) model <= load_value;
    else if (dec && model != '0) model <= model - 1'b1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model);

  a_at_one :
  assert property (@(posedge clk) disable iff (!rst_n) at_one == (model == 1));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({count, at_one}));

endmodule

bind ast_down_count ast_down_count_chk #(
    .WIDTH(WIDTH)
) u_ast_down_count_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (load),
    .load_value(load_value),
    .dec       (dec),
    .count     (count),
    .at_one    (at_one)
);
