// ============================================================================
// ast_down_count.v : split down counter with registered end flags
// ============================================================================

module ast_down_count #(
    parameter integer WIDTH = 32
) (
    clk,
    rst_n,
    load,
    load_value,
    dec,
    count,
    at_one
);

  localparam integer LOW_W = WIDTH / 2;
  localparam integer HIGH_W = WIDTH - LOW_W;

  // ==========================================================================
  // Ports
  // ==========================================================================
  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [WIDTH-1:0] load_value;
  input wire dec;
  output wire [WIDTH-1:0] count;
  output reg at_one;

  // ==========================================================================
  // Halves
  // ==========================================================================
  // The borrow into the upper half is registered as the lower half being
  // zero, and both end flags are registered, so no edge sees a full-width
  // borrow chain or a full-width compare behind a decrement.
  localparam [WIDTH-1:0] ONE = {{(WIDTH - 1) {1'b0}}, 1'b1};
  localparam [WIDTH-1:0] TWO = {{(WIDTH - 2) {1'b0}}, 2'd2};
  localparam [LOW_W-1:0] LOW_ONE = {{(LOW_W - 1) {1'b0}}, 1'b1};

  reg [LOW_W-1:0] count_low;
  reg [HIGH_W-1:0] count_high;
  reg low_zero;
  reg at_zero;

  wire step = dec && !at_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low  <= {LOW_W{1'b0}};
      count_high <= {HIGH_W{1'b0}};
      low_zero   <= 1'b1;
      at_zero    <= 1'b1;
      at_one     <= 1'b0;
    end else if (load) begin
      count_low  <= load_value[0+:LOW_W];
      count_high <= load_value[LOW_W+:HIGH_W];
      low_zero   <= (load_value[0+:LOW_W] == {LOW_W{1'b0}});
      at_zero    <= (load_value == {WIDTH{1'b0}});
      at_one     <= (load_value == ONE);
    end else if (step) begin
      count_low <= count_low - 1'b1;
      if (low_zero) count_high <= count_high - 1'b1;
      low_zero <= (count_low == LOW_ONE);
      at_zero  <= at_one;
      at_one   <= (count == TWO);
    end
  end

  assign count = {count_high, count_low};

endmodule
