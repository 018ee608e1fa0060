// ============================================================================
// ast_psn_egress.v : end of chain and egress pins
// ============================================================================

module ast_psn_egress #(
    parameter integer W = 16
) (
    clk,
    rst_n,
    in_valid,
    in_data,
    out_valid,
    out_data
);

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;

  // last node
  input wire in_valid;
  input wire [W-1:0] in_data;

  // egress pins
  output reg out_valid;
  output reg [W-1:0] out_data;

  // ==========================================================================
  // Egress register
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_data  <= {W{1'b0}};
    end else begin
      out_valid <= in_valid;
      out_data  <= in_data;
    end
  end

endmodule
