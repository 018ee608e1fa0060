// ============================================================================
// tb_timer.sv : timer unit at both reset states and long watchdogs
// ============================================================================

module tb_timer;

  localparam int HALF = 5;
  localparam int BENCHES = 7;
  localparam int WATCHDOG_CYCLES = 1_200_000;

  logic clk = 1'b0;
  logic [BENCHES-1:0] finished;
  int errors[BENCHES];
  int checks[BENCHES];

  always #HALF clk = ~clk;

  // ==========================================================================
  // Benches
  // ==========================================================================
  // timer off from reset, the MINIMAL row's period
  stc_timer_bench #(
      .RST_PERIOD  (32'd1000),
      .RST_PERIODIC(1'b0),
      .SEED        (1),
      .LONG_FIRST  (-1),
      .LONG_LAST   (-1)
  ) u_off (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0]),
      .checks  (checks[0])
  );

  // timer on from reset, the TIMER row's period
  stc_timer_bench #(
      .RST_PERIOD  (32'd300),
      .RST_PERIODIC(1'b1),
      .SEED        (2),
      .LONG_FIRST  (-1),
      .LONG_LAST   (-1)
  ) u_on (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1]),
      .checks  (checks[1])
  );

  // timer on from reset at PERIOD 1
  stc_timer_bench #(
      .RST_PERIOD  (32'd1),
      .RST_PERIODIC(1'b1),
      .SEED        (3),
      .LONG_FIRST  (-1),
      .LONG_LAST   (-1)
  ) u_on_one (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2]),
      .checks  (checks[2])
  );

  // SHIFT 16 to 20, and values above 20 acting as 20
  stc_timer_bench #(
      .RST_PERIOD  (32'd1000),
      .RST_PERIODIC(1'b0),
      .SEED        (4),
      .LONG_FIRST  (16),
      .LONG_LAST   (19)
  ) u_long_16 (
      .clk     (clk),
      .finished(finished[3]),
      .errors  (errors[3]),
      .checks  (checks[3])
  );

  stc_timer_bench #(
      .RST_PERIOD  (32'd1000),
      .RST_PERIODIC(1'b0),
      .SEED        (5),
      .LONG_FIRST  (20),
      .LONG_LAST   (20)
  ) u_long_20 (
      .clk     (clk),
      .finished(finished[4]),
      .errors  (errors[4]),
      .checks  (checks[4])
  );

  stc_timer_bench #(
      .RST_PERIOD  (32'd1000),
      .RST_PERIODIC(1'b0),
      .SEED        (6),
      .LONG_FIRST  (21),
      .LONG_LAST   (21)
  ) u_long_21 (
      .clk     (clk),
      .finished(finished[5]),
      .errors  (errors[5]),
      .checks  (checks[5])
  );

  stc_timer_bench #(
      .RST_PERIOD  (32'd1000),
      .RST_PERIODIC(1'b0),
      .SEED        (7),
      .LONG_FIRST  (31),
      .LONG_LAST   (31)
  ) u_long_31 (
      .clk     (clk),
      .finished(finished[6]),
      .errors  (errors[6]),
      .checks  (checks[6])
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
