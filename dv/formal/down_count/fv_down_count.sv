// ============================================================================
// fv_down_count.sv : formal harness, split counter equals a plain count
// ============================================================================

module fv_down_count (
    input wire        clk,
    input wire        rst_n,
    input wire        load,
    input wire [31:0] load_value,
    input wire        dec
);

  localparam integer WIDTH = 32;

  wire [WIDTH-1:0] count;
  wire at_one;

  ast_down_count #(
      .WIDTH(WIDTH)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_value(load_value),
      .dec       (dec),
      .count     (count),
      .at_one    (at_one)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  reg started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // reset in the first cycle only
  always @(*) assume (rst_n == started);

  // ==========================================================================
  // Reference count
  // ==========================================================================
  reg [WIDTH-1:0] model;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model <= {WIDTH{1'b0}};
    else if (load) model <= load_value;
    else if (dec && model != {WIDTH{1'b0}}) model <= model - 1'b1;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (started && rst_n) begin
      assert (count == model);
      assert (at_one == (model == 32'd1));

      // induction strengthening
      assert (u_count.at_zero == (model == 32'd0));
      assert (u_count.low_zero == (model[15:0] == 16'd0));

      // the borrow into the upper half and the two end flags are reached
      cover (model == 32'h0001_0000 && $past(model) == 32'h0001_0001);
      cover (model == 32'h0000_FFFF && $past(model) == 32'h0001_0000);
      cover (at_one && $past(count) == 32'd2);
    end
  end

endmodule
