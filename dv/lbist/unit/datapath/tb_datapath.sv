// ============================================================================
// tb_datapath.sv : logic BIST data path and clock gate units
// ============================================================================

module tb_datapath;

  localparam int HALF = 10;
  localparam int BENCHES = 4;
  localparam int CYCLES = 20000;
  // the longest bench takes CYCLES plus its segment gaps, under 1.2 CYCLES
  localparam int WATCHDOG_CYCLES = 2 * CYCLES;

  // rows under test
  localparam int ROW_PROD = 0;
  localparam int ROW_LARGE = 3;
  localparam int ROW_SMALL = 4;

  logic clk = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];
  int checks[BENCHES];

  always #HALF clk = ~clk;

  // ==========================================================================
  // Benches
  // ==========================================================================
  lbist_datapath_bench #(
      .ROW   (ROW_PROD),
      .CYCLES(CYCLES)
  ) u_prod (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  lbist_datapath_bench #(
      .ROW   (ROW_LARGE),
      .CYCLES(CYCLES)
  ) u_large (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  lbist_datapath_bench #(
      .ROW   (ROW_SMALL),
      .CYCLES(CYCLES)
  ) u_small (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  lbist_clock_gate_bench #(
      .CYCLES(CYCLES / 4)
  ) u_clock_gate (
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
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
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] == 0) begin
        total_errors++;
        $error("bench %0d ran no check", i);
      end
    end
    $display("%0d checks, %0d errors in %0d cycles", total_checks, total_errors, cycle);
    if (total_errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
