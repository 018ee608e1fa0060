// ============================================================================
// tb_node.sv : node field logic and register framing
// ============================================================================

module tb_node;

  localparam int BENCHES = 8;

  logic [BENCHES-1:0] done;
  int errors[BENCHES];

  // ==========================================================================
  // Benches
  // ==========================================================================
  psn_node_bench #(
      .W      (8),
      .CH     (5),
      .NODE_ID(3),
      .PROGRAM(0)
  ) u_w8_ch5 (
      .done  (done[0]),
      .errors(errors[0])
  );

  psn_node_bench #(
      .W      (8),
      .CH     (32),
      .NODE_ID(1),
      .PROGRAM(0)
  ) u_w8_ch32 (
      .done  (done[1]),
      .errors(errors[1])
  );

  psn_node_bench #(
      .W      (16),
      .CH     (7),
      .NODE_ID(30),
      .PROGRAM(0)
  ) u_w16_ch7 (
      .done  (done[2]),
      .errors(errors[2])
  );

  psn_node_bench #(
      .W      (16),
      .CH     (32),
      .NODE_ID(2),
      .PROGRAM(0)
  ) u_w16_ch32 (
      .done  (done[3]),
      .errors(errors[3])
  );

  psn_node_bench #(
      .W      (32),
      .CH     (1),
      .NODE_ID(5),
      .PROGRAM(0)
  ) u_w32_ch1 (
      .done  (done[4]),
      .errors(errors[4])
  );

  psn_node_bench #(
      .W      (32),
      .CH     (32),
      .NODE_ID(17),
      .PROGRAM(0)
  ) u_w32_ch32 (
      .done  (done[5]),
      .errors(errors[5])
  );

  // repair nodes, whose status changes within a read
  psn_snapshot_bench #(
      .W      (8),
      .NODE_ID(4)
  ) u_snapshot_w8 (
      .done  (done[6]),
      .errors(errors[6])
  );

  psn_snapshot_bench #(
      .W      (16),
      .NODE_ID(29)
  ) u_snapshot_w16 (
      .done  (done[7]),
      .errors(errors[7])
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
