// ============================================================================
// tb_engine.sv : engine port at three accept windows
// ============================================================================

module tb_engine;

  localparam int HALF = 5;
  localparam int BENCHES = 3;
  localparam int WATCHDOG_CYCLES = 1_000_000;

  logic clk = 1'b0;
  logic [BENCHES-1:0] finished;
  int errors[BENCHES];
  int checks[BENCHES];

  always #HALF clk = ~clk;

  // ==========================================================================
  // Benches
  // ==========================================================================
  // the shortest window, the production row's and the longest
  stc_engine_bench #(
      .ACCEPT(4),
      .SEED  (1)
  ) u_short (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0]),
      .checks  (checks[0])
  );

  stc_engine_bench #(
      .ACCEPT(16),
      .SEED  (2)
  ) u_prod (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1]),
      .checks  (checks[1])
  );

  stc_engine_bench #(
      .ACCEPT(255),
      .SEED  (3)
  ) u_long (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2]),
      .checks  (checks[2])
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: benches not done after %0d cycles", cycle);
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  initial begin
    int total_errors;
    int total_checks;
    wait (&finished);
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    $display("%0d checks, %0d errors, %0d cycles", total_checks, total_errors, cycle);
    if (total_errors == 0 && total_checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
