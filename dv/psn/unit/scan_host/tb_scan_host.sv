// ============================================================================
// tb_scan_host.sv : scan host in a node with a core model
// ============================================================================

module tb_scan_host;

  localparam int BENCHES = 4;

  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  // ==========================================================================
  // Benches
  // ==========================================================================
  // The three-bit fail count reaches saturation within the program.
  psn_node_bench #(
      .W           (16),
      .CH          (4),
      .NODE_ID     (1),
      .FAIL_COUNT_W(3),
      .PROGRAM     (1)
  ) u_w16_ch4_count3 (
      .done  (done[0]),
      .errors(errors[0])
  );

  psn_node_bench #(
      .W      (8),
      .CH     (2),
      .NODE_ID(5),
      .PROGRAM(1)
  ) u_w8_ch2 (
      .done  (done[1]),
      .errors(errors[1])
  );

  psn_node_bench #(
      .W      (32),
      .CH     (13),
      .NODE_ID(9),
      .PROGRAM(1)
  ) u_w32_ch13 (
      .done  (done[2]),
      .errors(errors[2])
  );

  psn_node_bench #(
      .W      (16),
      .CH     (32),
      .NODE_ID(30),
      .PROGRAM(1)
  ) u_w16_ch32 (
      .done  (done[3]),
      .errors(errors[3])
  );


  // ==========================================================================
  // Result
  // ==========================================================================
  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("%0d errors", total);
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "watchdog: benches did not finish");
  end

endmodule
