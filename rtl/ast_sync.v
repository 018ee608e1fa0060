// ============================================================================
// ast_sync.v : two-flop clock domain crossing synchronizer
// ============================================================================

module ast_sync #(
    parameter integer WIDTH = 1
) (
    clk,
    rst_n,
    d,
    q
);

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] d;
  output wire [WIDTH-1:0] q;

  // Each bit is synchronized on its own, so a multi-bit bus must be a toggle,
  // a Gray code or held stable until its qualifier has crossed.
  reg [WIDTH-1:0] meta_q;
  reg [WIDTH-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= {WIDTH{1'b0}};
      sync_q <= {WIDTH{1'b0}};
    end else begin
      meta_q <= d;
      sync_q <= meta_q;
    end
  end

  assign q = sync_q;

endmodule
