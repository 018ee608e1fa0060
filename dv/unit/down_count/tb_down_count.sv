// ============================================================================
// tb_down_count.sv : split down counter against a plain count
// ============================================================================

module tb_down_count;

  localparam int WIDTH = 32;
  localparam longint WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic load = 1'b0;
  logic [WIDTH-1:0] load_value = '0;
  logic dec = 1'b0;
  logic [WIDTH-1:0] count;
  logic at_one;
  longint cycles = 0;

  always #5 clk = ~clk;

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
  // Reference count and checks
  // ==========================================================================
  logic [WIDTH-1:0] model = '0;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycles);
    if (rst_n) begin
      if (load) model <= load_value;
      else if (dec && model != '0) model <= model - 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (count !== model || at_one !== (model == 1)) begin
        errors++;
        if (errors <= 20)
          $error("t=%0t count %0h at_one %0b, expected %0h", $time, count, at_one, model);
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Loads a value, then runs a number of cycles, each with the given chance
  // of a decrement.
  task automatic run(input logic [WIDTH-1:0] value, input int length, input int percent);
    @(negedge clk);
    load       = 1'b1;
    load_value = value;
    @(negedge clk);
    load = 1'b0;
    for (int n = 0; n < length; n++) begin
      dec = ($urandom_range(0, 99) < percent);
      @(negedge clk);
    end
    dec = 1'b0;
  endtask

  initial begin
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // short counts, each run to 0 and past it
    run(32'd1, 4, 100);
    run(32'd2, 5, 100);
    run(32'd3, 8, 60);
    run(32'd0, 4, 100);

    // borrows into the upper half
    run(32'h0001_0000, 4, 100);
    run(32'h0001_0001, 6, 100);
    run(32'h0002_0002, 6, 100);
    run(32'h0000_FFFF, 70_000, 100);
    run(32'h0001_0003, 70_000, 100);

    // the largest count, through one wrap of the lower half
    run(32'hFFFF_FFFF, 70_000, 100);
    run(32'hFFFF_0001, 8, 100);

    // a load in the middle of a count, and random counts with gaps
    run(32'h0000_0010, 5, 100);
    run(32'h0000_0005, 12, 100);
    for (int n = 0; n < 200; n++) run($urandom_range(0, 40), $urandom_range(0, 60), 70);
    for (int n = 0; n < 20; n++)
    run({$urandom_range(0, 3), 16'h0000} + 16'($urandom_range(0, 4)), $urandom_range(0, 12), 90);

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $error("TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
